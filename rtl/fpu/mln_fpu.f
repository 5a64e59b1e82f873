+incdir+rtl/common
rtl/pkg/mln_pkg.sv
rtl/fpu/mln_fpu_pkg.sv
rtl/fpu/mln_fpu_lzc_tree.sv
rtl/fpu/mln_fpu_lzc.sv
rtl/fpu/mln_fpu_round.sv
rtl/fpu/mln_fpu_misc.sv
rtl/fpu/mln_fpu_fma_front.sv
rtl/fpu/mln_fpu_fma_back.sv
rtl/fpu/mln_fpu_to_int.sv
rtl/fpu/mln_fpu_divsqrt.sv
rtl/fpu/mln_fpu.sv
