dv/macros/btp_macro_pkg.sv
dv/macros/btp_macro_model.sv
dv/macros/fakeram_512x8.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x32.sv
