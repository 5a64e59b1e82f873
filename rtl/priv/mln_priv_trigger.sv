// Sdtrig triggers: tselect, tdata1 to tdata3, tinfo, tcontrol

`include "mln_assert.svh"

// Four mcontrol6 triggers, of which trigger 0 can also count instructions.
// We register the enables for fetch and the LSU with the privilege, debug mode
// and tcontrol.mte folded in, and set hit0 the cycle after a trigger trap by
// comparing its tval again with the triggers of the kind of access that
// trapped. A spent icount raises a request that W takes like an interrupt,
// and we also give it for the next cycle, so that it can be registered with
// the interrupt pick.
module mln_priv_trigger (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  mln_priv_pkg::csr_addr_t csr_addr_i,
    input  mln_pkg::csr_op_e        csr_op_i,
    input  mln_pkg::xlen_t          csr_wdata_i,
    input  logic                    csr_write_i,
    output logic                    csr_hit_o,
    output mln_pkg::xlen_t          csr_rdata_o,

    input mln_pkg::priv_e                 priv_i,
    input logic                           debug_mode_i,
    input mln_pkg::trap_req_t             trap_req_i,
    input logic                           status_trap_i,
    input logic                           mret_i,
    input mln_priv_pkg::instret_t         instret_i,

    output mln_pkg::trigger_cfg_t cfg_o,
    output logic                  count_fire_o,
    output logic                  count_fire_debug_o,
    output logic                  count_fire_next_o,
    output logic                  count_active_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  localparam csr_addr_t CsrTselect = 12'h7A0;
  localparam csr_addr_t CsrTdata1 = 12'h7A1;
  localparam csr_addr_t CsrTdata2 = 12'h7A2;
  localparam csr_addr_t CsrTdata3 = 12'h7A3;
  localparam csr_addr_t CsrTinfo = 12'h7A4;
  localparam csr_addr_t CsrTcontrol = 12'h7A5;

  localparam int unsigned SelectWidth = $clog2(NumTriggers);
  localparam int unsigned CountWidth = 14;

  // Only trigger 0 counts instructions
  localparam logic [NumTriggers-1:0] IcountTriggers = 4'b0001;

  typedef enum logic [3:0] {
    TypeIcount    = 4'd3,
    TypeMcontrol6 = 4'd6,
    TypeDisabled  = 4'd15
  } trigger_type_e;

  // tdata1 fields of both types
  localparam int unsigned Tdata1Type = 60;
  localparam int unsigned Tdata1Dmode = 59;
  localparam int unsigned Mc6Hit0 = 22;
  localparam int unsigned Mc6Action = 12;
  localparam int unsigned Mc6Match = 7;
  localparam int unsigned Mc6M = 6;
  localparam int unsigned Mc6S = 4;
  localparam int unsigned Mc6U = 3;
  localparam int unsigned Mc6Execute = 2;
  localparam int unsigned Mc6Store = 1;
  localparam int unsigned Mc6Load = 0;
  localparam int unsigned IcountHit = 24;
  localparam int unsigned IcountCount = 10;
  localparam int unsigned IcountM = 9;
  localparam int unsigned IcountPending = 8;
  localparam int unsigned IcountS = 7;
  localparam int unsigned IcountU = 6;
  localparam int unsigned IcountAction = 0;
  localparam int unsigned ActionWidth4 = 4;
  localparam int unsigned ActionWidth6 = 6;
  localparam int unsigned MatchWidth = 4;

  // tinfo: version 1 and the types each trigger takes
  localparam int unsigned TinfoVersion = 24;
  localparam logic [7:0] SdtrigVersion = 8'd1;
  localparam logic [15:0] InfoAddress = 16'h8040;
  localparam logic [15:0] InfoCounting = 16'h8048;

  localparam int unsigned TcontrolMte = 3;
  localparam int unsigned TcontrolMpte = 7;

  typedef logic [SelectWidth-1:0] select_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    trigger_type_e  kind;
    logic           dmode;
    logic           hit;
    logic           enter_debug;
    trigger_match_e match;
    logic           m;
    logic           s;
    logic           u;
    logic           execute;
    logic           store;
    logic           load;
    count_t         count;
    logic           pending;
  } trigger_t;

  localparam trigger_t TriggerReset = '{kind: TypeDisabled, match: TriggerMatchEqual, default: '0};

  select_t                     select_q, select_d;
  trigger_t [NumTriggers-1:0]  trigger_q, trigger_d;
  xlen_t    [NumTriggers-1:0]  address_q, address_d;
  xlen_t    [NumTriggers-1:0]  care_q, care_d;
  logic                        mte_q, mte_d;
  logic                        mpte_q, mpte_d;

  function automatic xlen_t tdata1_value(trigger_t trigger);
    xlen_t value;
    value = '0;
    value[Tdata1Type+:4] = trigger.kind;
    value[Tdata1Dmode] = trigger.dmode;
    unique case (trigger.kind)
      TypeMcontrol6: begin
        value[Mc6Hit0] = trigger.hit;
        value[Mc6Action+:ActionWidth4] = ActionWidth4'(trigger.enter_debug);
        value[Mc6Match+:MatchWidth] = MatchWidth'(trigger.match);
        value[Mc6M] = trigger.m;
        value[Mc6S] = trigger.s;
        value[Mc6U] = trigger.u;
        value[Mc6Execute] = trigger.execute;
        value[Mc6Store] = trigger.store;
        value[Mc6Load] = trigger.load;
      end
      TypeIcount: begin
        value[IcountHit] = trigger.hit;
        value[IcountCount+:CountWidth] = trigger.count;
        value[IcountM] = trigger.m;
        value[IcountPending] = trigger.pending;
        value[IcountS] = trigger.s;
        value[IcountU] = trigger.u;
        value[IcountAction+:ActionWidth6] = ActionWidth6'(trigger.enter_debug);
      end
      default: ;
    endcase
    return value;
  endfunction

  // A write of an unsupported type, match or action takes the nearest legal
  // value: disabled, equal and breakpoint
  function automatic trigger_t tdata1_write(xlen_t value, logic counting, logic debug_mode);
    trigger_t trigger;
    logic [3:0] kind;
    logic [MatchWidth-1:0] match;
    trigger = TriggerReset;
    kind = value[Tdata1Type+:4];
    match = value[Mc6Match+:MatchWidth];
    trigger.dmode = value[Tdata1Dmode] && debug_mode;
    if (kind == TypeMcontrol6) begin
      trigger.kind = TypeMcontrol6;
      trigger.hit = value[Mc6Hit0];
      trigger.enter_debug = trigger.dmode && (value[Mc6Action+:ActionWidth4] == ActionWidth4'(1));
      trigger.match = (match < MatchWidth'(4)) ? trigger_match_e'(match[1:0]) : TriggerMatchEqual;
      trigger.m = value[Mc6M];
      trigger.s = value[Mc6S];
      trigger.u = value[Mc6U];
      trigger.execute = value[Mc6Execute];
      trigger.store = value[Mc6Store];
      trigger.load = value[Mc6Load];
    end else if (kind == TypeIcount && counting) begin
      trigger.kind = TypeIcount;
      trigger.hit = value[IcountHit];
      trigger.enter_debug = trigger.dmode && (value[IcountAction+:ActionWidth6] == ActionWidth6'(1));
      trigger.count = value[IcountCount+:CountWidth];
      trigger.m = value[IcountM];
      trigger.pending = value[IcountPending];
      trigger.s = value[IcountS];
      trigger.u = value[IcountU];
    end
    return trigger;
  endfunction

  // CSR read
  trigger_t selected;
  logic     selected_writable;
  xlen_t    csr_old;
  xlen_t    csr_new;

  assign selected = trigger_q[select_q];
  assign selected_writable = !selected.dmode || debug_mode_i;

  always_comb begin
    csr_hit_o = 1'b1;
    csr_old   = '0;
    unique case (csr_addr_i)
      CsrTselect: csr_old = XLen'(select_q);
      CsrTdata1:  csr_old = tdata1_value(selected);
      CsrTdata2:  csr_old = address_q[select_q];
      CsrTdata3:  csr_old = '0;
      CsrTinfo: begin
        csr_old[TinfoVersion+:8] = SdtrigVersion;
        csr_old[15:0] = IcountTriggers[select_q] ? InfoCounting : InfoAddress;
      end
      CsrTcontrol: begin
        csr_old[TcontrolMte]  = mte_q;
        csr_old[TcontrolMpte] = mpte_q;
      end
      default:    csr_hit_o = 1'b0;
    endcase
  end

  assign csr_rdata_o = csr_old;
  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);

  // Mode checks, for the instructions of the current privilege
  logic trap_into_machine_q;
  logic mte_now;
  logic [NumTriggers-1:0] mode_enabled;
  logic [NumTriggers-1:0] allowed;

  // The enables for the cycle after a trap into M are built with mte already
  // cleared, so the handler's first fetch cannot match an M-mode trigger.
  assign mte_now = mte_q && !(trap_into_machine_q && (priv_i == PrivM));

  for (genvar index = 0; index < NumTriggers; index++) begin : gen_mode
    always_comb begin
      unique case (priv_i)
        PrivM:   mode_enabled[index] = trigger_q[index].m;
        PrivS:   mode_enabled[index] = trigger_q[index].s;
        default: mode_enabled[index] = trigger_q[index].u;
      endcase
    end

    // tcontrol.mte holds back breakpoint triggers only
    assign allowed[index] = !debug_mode_i && mode_enabled[index] &&
        ((priv_i != PrivM) || mte_now || trigger_q[index].enter_debug);
  end

  // Registered enables for fetch and the LSU
  logic [NumTriggers-1:0] execute_q, execute_d;
  logic [NumTriggers-1:0] load_q, load_d;
  logic [NumTriggers-1:0] store_q, store_d;

  always_comb begin
    for (int index = 0; index < NumTriggers; index++) begin
      execute_d[index] = allowed[index] && (trigger_q[index].kind == TypeMcontrol6) &&
          trigger_q[index].execute;
      load_d[index] = allowed[index] && (trigger_q[index].kind == TypeMcontrol6) &&
          trigger_q[index].load;
      store_d[index] = allowed[index] && (trigger_q[index].kind == TypeMcontrol6) &&
          trigger_q[index].store;
    end
  end

  always_comb begin
    for (int index = 0; index < NumTriggers; index++) begin
      cfg_o.trigger[index] = '{
          execute: execute_q[index],
          load: load_q[index],
          store: store_q[index],
          enter_debug: trigger_q[index].enter_debug,
          match: trigger_q[index].match,
          address: address_q[index],
          care_mask: care_q[index]
      };
    end
  end

  // Instruction count
  logic [NumTriggers-1:0] counting;
  logic [NumTriggers-1:0] count_done;
  logic [NumTriggers-1:0] fire;
  logic [NumTriggers-1:0] fire_debug;
  count_t [NumTriggers-1:0] count_next;
  logic count_taken;

  always_comb begin
    for (int index = 0; index < NumTriggers; index++) begin
      counting[index] = IcountTriggers[index] && (trigger_q[index].kind == TypeIcount) &&
          allowed[index] && (trigger_q[index].count != '0);
      count_next[index] = trigger_q[index].count;
      count_done[index] = 1'b0;
      if (counting[index]) begin
        if (instret_t'(trigger_q[index].count) > instret_i) begin
          count_next[index] = trigger_q[index].count - count_t'(instret_i);
        end else begin
          count_next[index] = '0;
          count_done[index] = 1'b1;
        end
      end
      fire[index] = IcountTriggers[index] && (trigger_q[index].kind == TypeIcount) &&
          allowed[index] && trigger_q[index].pending;
      fire_debug[index] = fire[index] && trigger_q[index].enter_debug;
    end
  end

  // Only the pending bit changes without a flush, so the other terms come
  // from this cycle.
  logic [NumTriggers-1:0] fire_next;

  always_comb begin
    for (int index = 0; index < NumTriggers; index++) begin
      fire_next[index] = IcountTriggers[index] && (trigger_q[index].kind == TypeIcount) &&
          allowed[index] && trigger_d[index].pending;
    end
  end

  assign count_fire_o = |fire;
  assign count_fire_debug_o = |fire_debug;
  assign count_active_o = |(counting | fire);
  assign count_fire_next_o = |fire_next;
  assign count_taken = trap_req_i.valid && trap_req_i.is_interrupt &&
      (trap_req_i.cause == TriggerCountCause);

  // Hits of address triggers, decided the cycle after the trap from its tval
  // and the kind of access that trapped
  logic                   trigger_trap;
  logic                   record_q;
  xlen_t                  record_tval_q;
  logic [NumTriggers-1:0] record_armed_q;
  logic [NumTriggers-1:0] record_armed_d;
  logic [NumTriggers-1:0] record_match;
  logic                   record_execute;
  logic [NumTriggers-1:0] record_kind;
  logic                   unused_record_hit;
  logic                   unused_record_debug;

  assign trigger_trap = trap_req_i.valid && !trap_req_i.is_interrupt && !trap_req_i.ebreak &&
      ((trap_req_i.cause == 5'(ExcBreakpoint)) || (trap_req_i.cause == 5'(ExcTriggerDebug)));
  assign record_execute = !trap_req_i.access_load && !trap_req_i.access_store;

  logic unused_trap_epc;
  assign unused_trap_epc = ^trap_req_i.epc;

  always_comb begin
    for (int index = 0; index < NumTriggers; index++) begin
      record_kind[index] = record_execute ? execute_q[index] :
          ((trap_req_i.access_load && load_q[index]) ||
           (trap_req_i.access_store && store_q[index]));
      record_armed_d[index] = record_kind[index] &&
          (trigger_q[index].enter_debug == (trap_req_i.cause == 5'(ExcTriggerDebug)));
    end
  end

  mln_trigger_match #(
      .Lanes   (1),
      .LowWidth(1)
  ) u_record_match (
      .cfg_i          (cfg_o),
      .execute_i      (1'b0),
      .load_i         (1'b0),
      .store_i        (1'b0),
      .high_i         (record_tval_q[XLen-1:1]),
      .low_i          (record_tval_q[0]),
      .address_match_o(record_match),
      .hit_o          (unused_record_hit),
      .enter_debug_o  (unused_record_debug)
  );

  // Next state
  always_comb begin
    select_d  = select_q;
    trigger_d = trigger_q;
    address_d = address_q;
    care_d    = care_q;
    mte_d     = mte_q;
    mpte_d    = mpte_q;

    for (int index = 0; index < NumTriggers; index++) begin
      trigger_d[index].count = count_next[index];
      if (count_done[index]) begin
        trigger_d[index].pending = 1'b1;
      end
      if (count_taken && fire[index]) begin
        trigger_d[index].pending = 1'b0;
        trigger_d[index].hit     = 1'b1;
      end
      if (record_q && record_armed_q[index] && record_match[index]) begin
        trigger_d[index].hit = 1'b1;
      end
    end

    if (trap_into_machine_q && (priv_i == PrivM)) begin
      mpte_d = mte_q;
      mte_d  = 1'b0;
    end else if (mret_i) begin
      mte_d = mpte_q;
    end

    // A CSR write is the youngest event of its cycle
    if (csr_write_i) begin
      unique case (csr_addr_i)
        CsrTselect: begin
          if (csr_new < XLen'(NumTriggers)) begin
            select_d = select_t'(csr_new);
          end
        end
        CsrTdata1: begin
          if (selected_writable) begin
            trigger_d[select_q] = tdata1_write(csr_new, IcountTriggers[select_q], debug_mode_i);
          end
        end
        CsrTdata2: begin
          if (selected_writable) begin
            address_d[select_q] = csr_new;
            // NAPOT ignores the trailing ones and the zero above them
            care_d[select_q] = ~(csr_new ^ (csr_new + 1'b1));
          end
        end
        CsrTcontrol: begin
          mte_d  = csr_new[TcontrolMte];
          mpte_d = csr_new[TcontrolMpte];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q            <= '0;
      trigger_q           <= {NumTriggers{TriggerReset}};
      address_q           <= '0;
      care_q              <= '0;
      mte_q               <= 1'b0;
      mpte_q              <= 1'b0;
      execute_q           <= '0;
      load_q              <= '0;
      store_q             <= '0;
      trap_into_machine_q <= 1'b0;
      record_q            <= 1'b0;
      record_tval_q       <= '0;
      record_armed_q      <= '0;
    end else begin
      select_q            <= select_d;
      trigger_q           <= trigger_d;
      address_q           <= address_d;
      care_q              <= care_d;
      mte_q               <= mte_d;
      mpte_q              <= mpte_d;
      execute_q           <= execute_d;
      load_q              <= load_d;
      store_q             <= store_d;
      trap_into_machine_q <= status_trap_i;
      record_q            <= trigger_trap;
      record_tval_q       <= trap_req_i.tval;
      record_armed_q      <= record_armed_d;
    end
  end

  // Invariants
  for (genvar index = 0; index < NumTriggers; index++) begin : gen_checks
    `MLN_ASSERT(debug_action_needs_dmode, trigger_q[index].enter_debug |-> trigger_q[index].dmode,
                clk_i, rst_ni)
    `MLN_ASSERT(no_match_in_debug_mode,
                debug_mode_i |=> !execute_q[index] && !load_q[index] && !store_q[index], clk_i,
                rst_ni)
  end
  logic [NumTriggers-1:0] icount_kind;

  for (genvar index = 0; index < NumTriggers; index++) begin : gen_kind
    assign icount_kind[index] = trigger_q[index].kind == TypeIcount;
  end

  `MLN_ASSERT(icount_where_built, (icount_kind & ~IcountTriggers) == '0, clk_i, rst_ni)
  `MLN_ASSERT(select_in_range, 32'(select_q) < NumTriggers, clk_i, rst_ni)
  `MLN_ASSERT(count_fire_outside_debug_mode, count_fire_o |-> !debug_mode_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(cfg_enables_known, {execute_q, load_q, store_q}, clk_i, rst_ni)
  `MLN_COVER(hit_recorded, record_q && |(record_armed_q & record_match), clk_i, rst_ni)

endmodule
