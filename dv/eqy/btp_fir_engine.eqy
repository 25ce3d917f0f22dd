# =============================================================================
# btp_fir_engine.eqy : FIR engine against a mutated copy
# =============================================================================
# The mutant runner replaces {rtl_list} by a build's file list and {gate_list}
# by the same list naming the mutated copy.

[gold]
read_slang -f {rtl_list} --top btp_fir_engine
prep -top btp_fir_engine
memory_map
opt_clean

[gate]
read_slang -f {gate_list} --top btp_fir_engine
prep -top btp_fir_engine
memory_map
opt_clean

[strategy sat]
use sat
depth 10
