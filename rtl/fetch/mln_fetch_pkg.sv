// Fetch, prediction and I-cache types

package mln_fetch_pkg;

  localparam int unsigned BlockHalfwords = mln_pkg::FetchBytes / 2;
  localparam int unsigned HalfwordIndexWidth = $clog2(BlockHalfwords);
  localparam int unsigned BlockOffsetWidth = $clog2(mln_pkg::FetchBytes);
  localparam int unsigned BlockPcWidth = mln_pkg::XLen - BlockOffsetWidth;
  localparam int unsigned BlocksPerLine = mln_pkg::LineBytes / mln_pkg::FetchBytes;

  typedef logic [HalfwordIndexWidth-1:0] halfword_index_t;
  typedef logic [BlockPcWidth-1:0] block_pc_t;
  typedef logic [BlockHalfwords-1:0] halfword_mask_t;
  typedef logic [mln_pkg::FetchWidth-1:0] block_data_t;

  // ---------------------------------------------------------------------------
  // Compact code address
  // ---------------------------------------------------------------------------

  // Bits [39:1] of a code address and whether bits [63:40] are all ones. Any
  // address that fetch can reach without a fault fits: Sv39 addresses are sign
  // extended from bit 38 and bare addresses stay below 2^40.
  localparam int unsigned CodeAddrLowWidth = mln_pkg::PaWidth - 1;

  typedef struct packed {
    logic                        upper_ones;
    logic [CodeAddrLowWidth-1:0] low;
  } code_addr_t;

  function automatic logic code_addr_fits(logic [mln_pkg::XLen-1:mln_pkg::PaWidth] upper);
    return (upper == '0) || (upper == '1);
  endfunction

  function automatic code_addr_t code_addr_pack(logic [mln_pkg::XLen-1:1] addr);
    code_addr_t packed_addr;
    packed_addr.upper_ones = &addr[mln_pkg::XLen-1:mln_pkg::PaWidth];
    packed_addr.low = addr[mln_pkg::PaWidth-1:1];
    return packed_addr;
  endfunction

  function automatic mln_pkg::pc_t code_addr_unpack(code_addr_t packed_addr);
    return {{(mln_pkg::XLen - mln_pkg::PaWidth) {packed_addr.upper_ones}}, packed_addr.low, 1'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // Predictor geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbSets = 512;
  localparam int unsigned BtbIndexWidth = $clog2(BtbSets);
  localparam int unsigned BtbTagLow = BlockOffsetWidth + BtbIndexWidth;
  localparam int unsigned BtbTagWidth = mln_pkg::PaWidth - BtbTagLow;

  // Bi-mode: a 2K choice table and two 1K direction tables, four counters a row
  localparam int unsigned CountersPerRow = 4;
  localparam int unsigned GranuleIndexWidth = $clog2(CountersPerRow);
  localparam int unsigned ChoiceRows = 512;
  localparam int unsigned ChoiceIndexWidth = $clog2(ChoiceRows);
  localparam int unsigned DirectionRows = 256;
  localparam int unsigned DirectionIndexWidth = $clog2(DirectionRows);

  localparam int unsigned ChoiceIndexHigh = BlockOffsetWidth + ChoiceIndexWidth - 1;
  localparam int unsigned DirectionIndexHigh = BlockOffsetWidth + DirectionIndexWidth - 1;
  localparam int unsigned GranuleLow = BlockOffsetWidth - GranuleIndexWidth;

  // The tables are stored as 64 RAM rows of 64 bits. A choice RAM row holds
  // eight choice rows, a direction RAM row four rows of each direction table.
  localparam int unsigned BimodeRamRows = 64;
  localparam int unsigned BimodeRamRowWidth = 64;
  localparam int unsigned BimodeRamIndexWidth = $clog2(BimodeRamRows);
  localparam int unsigned ChoiceSlotWidth = ChoiceIndexWidth - BimodeRamIndexWidth;
  localparam int unsigned DirectionSlotWidth = DirectionIndexWidth - BimodeRamIndexWidth;

  typedef logic [BtbIndexWidth-1:0] btb_index_t;
  typedef logic [BtbTagWidth-1:0] btb_tag_t;
  typedef logic [ChoiceIndexWidth-1:0] choice_index_t;
  typedef logic [DirectionIndexWidth-1:0] direction_index_t;
  typedef logic [GranuleIndexWidth-1:0] granule_index_t;
  typedef logic [BimodeRamIndexWidth-1:0] bimode_ram_index_t;
  typedef logic [ChoiceSlotWidth-1:0] choice_slot_t;
  typedef logic [DirectionSlotWidth-1:0] direction_slot_t;
  typedef logic [1:0] counter_t;
  typedef counter_t [CountersPerRow-1:0] counter_row_t;
  typedef counter_row_t [(1 << ChoiceSlotWidth)-1:0] choice_ram_row_t;

  typedef struct packed {
    counter_row_t taken_bank;
    counter_row_t not_taken_bank;
  } direction_pair_t;

  typedef direction_pair_t [(1 << DirectionSlotWidth)-1:0] direction_ram_row_t;
  typedef logic [mln_pkg::RasPointerWidth-1:0] ras_pointer_t;

  localparam counter_t CounterWeakNotTaken = 2'b01;
  localparam counter_t CounterWeakTaken = 2'b10;

  typedef struct packed {
    logic               valid;
    btb_tag_t           tag;
    halfword_index_t    position;
    mln_pkg::btb_kind_e kind;
    code_addr_t         target;
  } btb_entry_t;

  typedef btb_entry_t [BtbWays-1:0] btb_row_t;

  // The global history is a path history. Every taken jump or branch shifts
  // in one bit, the parity of its address bits [5:1] and its target bits
  // [5:1]. A block that falls through leaves the history alone, so the block
  // looked up behind it in the same cycle sees the history that F2 leaves, and
  // every instruction's record holds the history in effect just before it.
  localparam int unsigned HistoryPcHigh = BlockOffsetWidth + 1;

  function automatic mln_pkg::ghist_t history_push(
      mln_pkg::ghist_t history, logic [HistoryPcHigh:1] branch_pc, logic [HistoryPcHigh:1] target);
    return (history << 1) | mln_pkg::GhistWidth'(^{branch_pc, target});
  endfunction

  // Twelve history bits folded onto the eight block address bits
  function automatic direction_index_t direction_index(direction_index_t block_bits,
                                                       mln_pkg::ghist_t history);
    return block_bits ^ history[DirectionIndexWidth-1:0] ^
        DirectionIndexWidth'(history[mln_pkg::GhistWidth-1:DirectionIndexWidth]);
  endfunction

  // Saturating two-bit counter step
  function automatic counter_t counter_step(counter_t value, logic taken);
    if (taken) begin
      return (value == 2'b11) ? value : value + 2'd1;
    end
    return (value == 2'b00) ? value : value - 2'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // Predictor lookup and update
  // ---------------------------------------------------------------------------

  // Lookup result in F2 for the block read in F1
  typedef struct packed {
    logic [BtbWays-1:0]               hit;
    halfword_index_t [BtbWays-1:0]    position;
    mln_pkg::btb_kind_e [BtbWays-1:0] kind;
    code_addr_t [BtbWays-1:0]         target;
    logic [CountersPerRow-1:0]        choice_taken;
    logic [CountersPerRow-1:0]        direction_taken;
    logic [CountersPerRow-1:0]        weak_counter;
  } bp_lookup_t;

  // Resolved branch waiting to train the BTB and the counters
  typedef struct packed {
    logic [mln_pkg::PaWidth-1:1] pc;
    mln_pkg::btb_kind_e          kind;
    logic                        conditional;
    logic                        taken;
    logic                        allocate;
    code_addr_t                  target;
    logic                        choice_taken;
    mln_pkg::ghist_t             history;
  } bp_train_t;

  // ---------------------------------------------------------------------------
  // I-cache lookup interface
  // ---------------------------------------------------------------------------

  // F2 answer for the block looked up in F1. A replay means the block was not
  // delivered: fetch looks it up again once the cache raises ready.
  typedef struct packed {
    logic                valid;
    logic                replay;
    block_data_t         data;
    halfword_mask_t      fault;
    mln_pkg::exc_cause_e cause;
  } ic_rsp_t;

  // ---------------------------------------------------------------------------
  // I-cache internals
  // ---------------------------------------------------------------------------

  localparam int unsigned IcacheWays = 4;
  localparam int unsigned IcacheMshrs = 3;
  localparam int unsigned IcacheWayIndexWidth = $clog2(IcacheWays);
  localparam int unsigned IcacheMshrIndexWidth = $clog2(IcacheMshrs);
  localparam int unsigned IcacheTagWidth = mln_pkg::PpnWidth;
  localparam int unsigned BeatIndexWidth = $clog2(mln_pkg::BeatsPerLine);

  typedef logic [IcacheWayIndexWidth-1:0] icache_way_t;
  typedef logic [IcacheMshrIndexWidth-1:0] icache_mshr_index_t;
  typedef logic [IcacheTagWidth-1:0] icache_tag_t;
  typedef icache_tag_t [IcacheWays-1:0] icache_tag_row_t;

  typedef enum logic [2:0] {
    MshrFree,
    MshrRequest,
    MshrFill,
    MshrTagRead,
    MshrTagWrite
  } mshr_state_e;

  // What a replayed lookup waits for before fetch may try again
  typedef enum logic [2:0] {
    WaitNone,
    WaitWalker,
    WaitMshr,
    WaitAnyMshr,
    WaitPmpScan
  } icache_wait_e;

  // ---------------------------------------------------------------------------
  // Fetch queue
  // ---------------------------------------------------------------------------

  // Prediction made for a block, shared by its instructions
  typedef struct packed {
    logic                                    taken;
    halfword_index_t                         taken_position;
    mln_pkg::pc_t                            target;
    halfword_mask_t                          btb_hit;
    mln_pkg::btb_kind_e [BlockHalfwords-1:0] kind;
    logic [CountersPerRow-1:0]               choice_taken;
    logic [CountersPerRow-1:0]               direction_taken;
    logic [CountersPerRow-1:0]               weak_counter;
    mln_pkg::ghist_t                         history;
    ras_pointer_t                            ras_pointer;
  } block_pred_t;

  typedef struct packed {
    block_pc_t           pc;
    block_data_t         data;
    halfword_index_t     first;
    halfword_index_t     last;
    halfword_mask_t      fault;
    mln_pkg::exc_cause_e cause;
    halfword_mask_t      trigger;
    halfword_mask_t      trigger_debug;
    block_pred_t         pred;
  } fetch_block_t;

  // ---------------------------------------------------------------------------
  // Predecode
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FlowNone,
    FlowBranch,
    FlowJump,
    FlowIndirect
  } flow_e;

  // Control-flow class from the low halfword alone, which holds the opcode
  // and funct3 of every jump and branch
  function automatic flow_e predecode_flow(logic [15:0] halfword);
    logic [2:0] funct3;
    funct3 = halfword[15:13];
    unique case (halfword[1:0])
      2'b11: begin
        unique case (halfword[6:0])
          7'b1100011: return (halfword[14:13] == 2'b01) ? FlowNone : FlowBranch;
          7'b1101111: return FlowJump;
          7'b1100111: return (halfword[14:12] == 3'b000) ? FlowIndirect : FlowNone;
          default: return FlowNone;
        endcase
      end
      2'b01: begin
        unique case (funct3)
          3'b101: return FlowJump;
          3'b110, 3'b111: return FlowBranch;
          default: return FlowNone;
        endcase
      end
      2'b10: begin
        // c.jr and c.jalr: rs1 not zero, rs2 zero
        if (funct3 == 3'b100 && halfword[11:7] != 5'd0 && halfword[6:2] == 5'd0) begin
          return FlowIndirect;
        end
        return FlowNone;
      end
      default: return FlowNone;
    endcase
  endfunction

  function automatic logic kind_fits_flow(mln_pkg::btb_kind_e kind, flow_e flow);
    unique case (kind)
      mln_pkg::BtbBranch: return flow == FlowBranch;
      mln_pkg::BtbJump, mln_pkg::BtbCall: return flow == FlowJump;
      mln_pkg::BtbReturn, mln_pkg::BtbIndirect, mln_pkg::BtbIndirectCall:
      return flow == FlowIndirect;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic kind_pushes(mln_pkg::btb_kind_e kind);
    return (kind == mln_pkg::BtbCall) || (kind == mln_pkg::BtbIndirectCall);
  endfunction

  function automatic logic kind_pops(mln_pkg::btb_kind_e kind);
    return kind == mln_pkg::BtbReturn;
  endfunction

endpackage
