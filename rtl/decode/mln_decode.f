rtl/decode/mln_isa_pkg.sv
rtl/decode/mln_rvc_expander.sv
rtl/decode/mln_insn_decoder.sv
rtl/decode/mln_decode.sv
