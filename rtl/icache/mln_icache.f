rtl/icache/mln_itlb.sv
rtl/icache/mln_icache_mshr.sv
rtl/icache/mln_icache_snoop.sv
rtl/icache/mln_icache_lookup.sv
rtl/icache/mln_icache.sv
