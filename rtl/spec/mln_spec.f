rtl/spec/mln_spec_pkg.sv
rtl/spec/mln_spec_dq.sv
rtl/spec/mln_spec.sv
