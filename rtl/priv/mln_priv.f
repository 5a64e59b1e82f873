rtl/priv/mln_priv_pkg.sv
rtl/priv/mln_priv_status.sv
rtl/priv/mln_priv_irq.sv
rtl/priv/mln_priv_control.sv
rtl/priv/mln_priv_counters.sv
rtl/priv/mln_priv_pmp.sv
rtl/priv/mln_priv_fp.sv
rtl/priv/mln_priv_debug.sv
rtl/common/mln_trigger_match.sv
rtl/priv/mln_priv_trigger.sv
rtl/priv/mln_priv.sv
