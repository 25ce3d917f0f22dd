// =============================================================================
// btp_macro_pkg.sv : backdoor load of the RAM macro models
// =============================================================================

package btp_macro_pkg;

  localparam int unsigned MAX_WIDTH = 64;

  typedef logic [MAX_WIDTH-1:0] word_t;

  // Words waiting for their macro, by instance path
  word_t images[string][int unsigned];
  event load;

  // Open port recording, which also takes every word stored
  int record_fd = 0;

  // Instance path without escapes, so that RTL and netlist names compare
  function automatic string path_key(input string path);
    string key;
    key = "";
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] != "\\" && path[i] != " ") key = {key, string'(path[i])};
    end
    return key;
  endfunction

  // Path of the instance that holds the given one
  function automatic string parent_path(input string path);
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") return path.substr(0, i - 1);
    end
    return path;
  endfunction

  function automatic void store(input string path, input int unsigned address, input word_t value);
    images[path_key(path)][address] = value;
    if (record_fd != 0) $fdisplay(record_fd, "M %s %0h %0h", path_key(path), address, value);
  endfunction

endpackage
