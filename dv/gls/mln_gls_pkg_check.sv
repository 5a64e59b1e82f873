// Layout of the gate-level port types against mln_pkg, checked by slang

// Each field is set alone in both structs, and the two vectors must match.
`define MLN_GLS_SAME(field) \
  original = '0; \
  mirror = '0; \
  original.field = type(original.field)'(~type(original.field)'(0)); \
  mirror.field = '1; \
  if (original != mirror) return 0;

module mln_gls_pkg_check;

  function automatic bit same_axi_req();
    mln_pkg::axi_req_t original;
    mln_gls_pkg::axi_req_t mirror;
    if ($bits(original) != $bits(mirror)) return 0;
    `MLN_GLS_SAME(aw_valid)
    `MLN_GLS_SAME(aw.id)
    `MLN_GLS_SAME(aw.addr)
    `MLN_GLS_SAME(aw.len)
    `MLN_GLS_SAME(aw.size)
    `MLN_GLS_SAME(aw.burst)
    `MLN_GLS_SAME(aw.lock)
    `MLN_GLS_SAME(aw.cache)
    `MLN_GLS_SAME(aw.prot)
    `MLN_GLS_SAME(aw.user)
    `MLN_GLS_SAME(w_valid)
    `MLN_GLS_SAME(w.data)
    `MLN_GLS_SAME(w.strb)
    `MLN_GLS_SAME(w.last)
    `MLN_GLS_SAME(b_ready)
    `MLN_GLS_SAME(ar_valid)
    `MLN_GLS_SAME(ar.id)
    `MLN_GLS_SAME(ar.addr)
    `MLN_GLS_SAME(ar.len)
    `MLN_GLS_SAME(ar.size)
    `MLN_GLS_SAME(ar.burst)
    `MLN_GLS_SAME(ar.lock)
    `MLN_GLS_SAME(ar.cache)
    `MLN_GLS_SAME(ar.prot)
    `MLN_GLS_SAME(ar.user)
    `MLN_GLS_SAME(r_ready)
    return 1;
  endfunction

  function automatic bit same_axi_rsp();
    mln_pkg::axi_rsp_t original;
    mln_gls_pkg::axi_rsp_t mirror;
    if ($bits(original) != $bits(mirror)) return 0;
    `MLN_GLS_SAME(aw_ready)
    `MLN_GLS_SAME(w_ready)
    `MLN_GLS_SAME(b_valid)
    `MLN_GLS_SAME(b.id)
    `MLN_GLS_SAME(b.resp)
    `MLN_GLS_SAME(ar_ready)
    `MLN_GLS_SAME(r_valid)
    `MLN_GLS_SAME(r.id)
    `MLN_GLS_SAME(r.data)
    `MLN_GLS_SAME(r.resp)
    `MLN_GLS_SAME(r.last)
    return 1;
  endfunction

  function automatic bit same_trace();
    mln_pkg::trace_t original;
    mln_gls_pkg::trace_t mirror;
    if ($bits(original) != $bits(mirror)) return 0;
    `MLN_GLS_SAME(retire[0].valid)
    `MLN_GLS_SAME(retire[0].speculative)
    `MLN_GLS_SAME(retire[0].behind)
    `MLN_GLS_SAME(retire[0].epoch)
    `MLN_GLS_SAME(retire[0].seq)
    `MLN_GLS_SAME(retire[0].pc)
    `MLN_GLS_SAME(retire[0].insn)
    `MLN_GLS_SAME(retire[0].priv)
    `MLN_GLS_SAME(retire[0].rd_write)
    `MLN_GLS_SAME(retire[0].rd_late)
    `MLN_GLS_SAME(retire[0].rd_fp)
    `MLN_GLS_SAME(retire[0].rd)
    `MLN_GLS_SAME(retire[0].rd_wdata)
    `MLN_GLS_SAME(retire[0].mem_write)
    `MLN_GLS_SAME(retire[0].mem_vaddr)
    `MLN_GLS_SAME(retire[0].mem_paddr)
    `MLN_GLS_SAME(retire[0].mem_size)
    `MLN_GLS_SAME(retire[0].mem_wdata)
    `MLN_GLS_SAME(retire[0].trap)
    `MLN_GLS_SAME(retire[0].is_interrupt)
    `MLN_GLS_SAME(retire[0].cause)
    `MLN_GLS_SAME(retire[0].tval)
    `MLN_GLS_SAME(retire[0].debug)
    `MLN_GLS_SAME(retire[1].valid)
    `MLN_GLS_SAME(retire[1].speculative)
    `MLN_GLS_SAME(retire[1].behind)
    `MLN_GLS_SAME(retire[1].epoch)
    `MLN_GLS_SAME(retire[1].seq)
    `MLN_GLS_SAME(retire[1].pc)
    `MLN_GLS_SAME(retire[1].insn)
    `MLN_GLS_SAME(retire[1].priv)
    `MLN_GLS_SAME(retire[1].rd_write)
    `MLN_GLS_SAME(retire[1].rd_late)
    `MLN_GLS_SAME(retire[1].rd_fp)
    `MLN_GLS_SAME(retire[1].rd)
    `MLN_GLS_SAME(retire[1].rd_wdata)
    `MLN_GLS_SAME(retire[1].mem_write)
    `MLN_GLS_SAME(retire[1].mem_vaddr)
    `MLN_GLS_SAME(retire[1].mem_paddr)
    `MLN_GLS_SAME(retire[1].mem_size)
    `MLN_GLS_SAME(retire[1].mem_wdata)
    `MLN_GLS_SAME(retire[1].trap)
    `MLN_GLS_SAME(retire[1].is_interrupt)
    `MLN_GLS_SAME(retire[1].cause)
    `MLN_GLS_SAME(retire[1].tval)
    `MLN_GLS_SAME(retire[1].debug)
    `MLN_GLS_SAME(late.valid)
    `MLN_GLS_SAME(late.seq)
    `MLN_GLS_SAME(late.rd_fp)
    `MLN_GLS_SAME(late.rd)
    `MLN_GLS_SAME(late.wdata)
    `MLN_GLS_SAME(drain.valid)
    `MLN_GLS_SAME(drain.paddr)
    `MLN_GLS_SAME(drain.byte_mask)
    `MLN_GLS_SAME(drain.data)
    `MLN_GLS_SAME(spec_event.commit)
    `MLN_GLS_SAME(spec_event.fail)
    `MLN_GLS_SAME(spec_event.epoch)
    `MLN_GLS_SAME(spec_event.fail_epochs)
    `MLN_GLS_SAME(spec_event.fail_cause)
    return 1;
  endfunction

  if (!same_axi_req()) begin : gen_axi_req_differs
    $error("mln_gls_pkg::axi_req_t differs from mln_pkg::axi_req_t");
  end

  if (!same_axi_rsp()) begin : gen_axi_rsp_differs
    $error("mln_gls_pkg::axi_rsp_t differs from mln_pkg::axi_rsp_t");
  end

  if (!same_trace()) begin : gen_trace_differs
    $error("mln_gls_pkg::trace_t differs from mln_pkg::trace_t");
  end

endmodule
