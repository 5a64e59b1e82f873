// Load-store unit types and helpers

package mln_lsu_pkg;

  import mln_pkg::*;

  // ---------------------------------------------------------------------------
  // L1D geometry, sized for the large build
  // ---------------------------------------------------------------------------

  localparam int unsigned NumWays = 4;
  localparam int unsigned WayWidth = 2;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = 2;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordOffsetWidth = 3;
  localparam int unsigned WordIndexWidth = LineOffsetWidth - WordOffsetWidth;
  localparam int unsigned MaxSetWidth = 7;
  localparam int unsigned PhysicalSetWidth = PageOffsetWidth - LineOffsetWidth;
  localparam int unsigned TagWidth = PaWidth - PageOffsetWidth;
  localparam int unsigned WordAddrWidth = PaWidth - WordOffsetWidth;
  localparam int unsigned PlruWidth = NumWays - 1;
  localparam int unsigned FillRowBeats = 2;

  localparam int unsigned ReservationHoldCycles = 128;
  localparam int unsigned ReservationCountWidth = 8;

  typedef logic [MaxSetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef tag_t [NumWays-1:0] tag_row_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [WordBytes-1:0] byte_mask_t;
  typedef logic [PlruWidth-1:0] plru_t;
  typedef logic [WordOffsetWidth-1:0] word_offset_t;
  typedef logic [ReservationCountWidth-1:0] reservation_count_t;

  // One data row of a way: four banks, half a line
  typedef word_t [NumBanks-1:0] half_line_t;
  typedef half_line_t [NumWays-1:0] data_rows_t;

  // ---------------------------------------------------------------------------
  // Array port
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    ClientNone,
    ClientSequencer,
    ClientE3,
    ClientPtw,
    ClientDrain,
    ClientE2,
    ClientPark
  } client_e;

  // Word access of the pipeline, walker and drain: a read returns the tag row
  // and the addressed word of every way, a write stores one word of one way.
  typedef struct packed {
    logic        read;
    logic        write;
    set_t        set;
    tag_t        tag;
    word_index_t word;
    way_t        way;
    word_t       wdata;
  } word_access_t;

  // Raw array command of the line sequencer
  typedef struct packed {
    logic                             tag_req;
    logic                             tag_write;
    set_t                             set;
    tag_row_t                         tag_wdata;
    logic [NumWays-1:0][NumBanks-1:0] data_req;
    logic                             data_write;
    logic                             data_half;
    half_line_t                       data_wdata;
  } array_cmd_t;

  // Line state change of the sequencer
  typedef struct packed {
    logic set_valid;
    logic clear_valid;
    logic plru_touch;
    set_t set;
    way_t way;
  } state_update_t;

  // Memory operation as it moves through E2 and E3
  typedef struct packed {
    lsu_op_e     op;
    amo_op_e     amo_op;
    mem_size_e   size;
    logic        mem_unsigned;
    xlen_t       store_data;
    epoch_t      epoch;
    logic        behind;
    logic        scout;
    logic        base_na;
    logic        data_na;
    sq_index_t   sq_index;
    sq_pointer_t sq_age;
  } lsu_op_t;

  // Result of the word read granted in the previous cycle
  typedef struct packed {
    logic    valid;
    client_e client;
    logic    hit;
    way_t    way;
    word_t   word;
  } lookup_t;

  // ---------------------------------------------------------------------------
  // MSHRs
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    MshrFree,
    MshrProbe,
    MshrSend,
    MshrWait,
    MshrFull
  } mshr_state_e;

  typedef struct packed {
    logic        valid;
    mshr_index_t index;
    logic        error;
  } mshr_done_t;

  // Miss of the current lookup owner. A speculative miss names its epoch so
  // that a fail can turn its fill into a prefetch.
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    set_t       set;
    logic       prefetch;
    logic       speculative;
    epoch_t     epoch;
  } mshr_alloc_t;

  // Line that must not be evicted or invalidated yet
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } line_guard_t;

  // ---------------------------------------------------------------------------
  // Store queue search
  // ---------------------------------------------------------------------------

  // Youngest older entry that overlaps the load, and whether any older entry
  // still has an unknown address
  typedef struct packed {
    logic      overlap;
    logic      covered;
    logic      data_known;
    logic      committed;
    logic      unknown_older;
    sq_index_t index;
  } sq_forward_t;

  // Address and data of a replayed store for its entry
  typedef struct packed {
    paddr_t     paddr;
    byte_mask_t byte_mask;
    word_t      data;
    logic       virtual_bit;
  } sq_update_t;

  // Speculative-read and deferred-alias marks of one L1D line
  typedef struct packed {
    epoch_mask_t read;
    epoch_mask_t aliased;
  } line_marks_t;

  typedef line_marks_t [NumWays-1:0] set_marks_t;

  // ---------------------------------------------------------------------------
  // Control states
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    E3Check,
    E3TlbWait,
    E3Lookup,
    E3Write,
    E3WaitMshr,
    E3WaitFree,
    E3Uncached,
    E3Done
  } e3_state_e;

  // What the op in E3 needs after translation
  typedef enum logic [2:0] {
    RouteFault,
    RouteFence,
    RouteTlbMiss,
    RouteUpdate,
    RouteIo,
    RouteCache,
    RouteUnknown
  } e3_route_e;

  // The load parked at W
  typedef enum logic [2:0] {
    ParkIdle,
    ParkLookup,
    ParkResult,
    ParkWaitMshr,
    ParkWaitFree,
    ParkWaitStore,
    ParkHeld,
    ParkDone
  } park_state_e;

  // A load entering the park from E3, with what it waits for
  typedef struct packed {
    logic        valid;
    park_state_e state;
    mshr_index_t mshr;
    sq_index_t   store;
    xlen_t       vaddr;
    paddr_t      paddr;
    set_t        set;
    mem_size_e   size;
    logic        mem_unsigned;
    logic        speculative;
    logic        behind;
    epoch_t      epoch;
    sq_pointer_t sq_age;
  } park_entry_t;

  // Speculative-read or alias mark set by a load
  typedef struct packed {
    logic        valid;
    set_t        set;
    way_t        way;
    epoch_mask_t epochs;
    logic        aliased;
  } mark_req_t;

  // A demand access that waits on an MSHR
  typedef struct packed {
    logic        valid;
    mshr_index_t index;
    logic        speculative;
  } mshr_join_t;

  typedef enum logic [1:0] {
    UncachedIdle,
    UncachedRequest,
    UncachedResponse,
    UncachedDone
  } uncached_state_e;

  typedef enum logic [2:0] {
    DrainIdle,
    DrainLookup,
    DrainWaitMshr,
    DrainWaitFree,
    DrainDrop
  } drain_state_e;

  typedef enum logic [2:0] {
    PtwIdle,
    PtwCheck,
    PtwLookup,
    PtwWrite,
    PtwWaitMshr,
    PtwWaitFree,
    PtwRespond
  } ptw_state_e;

  typedef enum logic [1:0] {
    SeqFill,
    SeqProbe,
    SeqSnoop
  } seq_kind_e;

  typedef enum logic [2:0] {
    StepIdle,
    StepDecide,
    StepRead,
    StepCapture,
    StepWrite0,
    StepWrite1
  } seq_step_e;

  typedef enum logic [1:0] {
    SnoopIdle,
    SnoopCheck,
    SnoopRun,
    SnoopHandoff
  } snoop_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic has_address(lsu_op_e op);
    return (op == LsuLoad) || (op == LsuStore) || (op == LsuLr) || (op == LsuSc) || (op == LsuAmo);
  endfunction

  function automatic access_e access_of(lsu_op_e op);
    return ((op == LsuLoad) || (op == LsuLr)) ? AccessRead : AccessWrite;
  endfunction

  // Epochs that are open, as the memory system sees them
  function automatic epoch_mask_t open_epochs(spec_mode_e mode, epoch_t oldest, epoch_t current);
    epoch_mask_t epochs = '0;
    if (mode != ModeNonSpeculative) begin
      epochs[oldest] = 1'b1;
      epochs[current] = 1'b1;
    end
    return epochs;
  endfunction

  function automatic byte_mask_t size_mask(mem_size_e size);
    unique case (size)
      Size1:   return 8'h01;
      Size2:   return 8'h03;
      Size4:   return 8'h0F;
      default: return 8'hFF;
    endcase
  endfunction

  function automatic logic is_misaligned(mem_size_e size, word_offset_t offset);
    unique case (size)
      Size1:   return 1'b0;
      Size2:   return offset[0];
      Size4:   return |offset[1:0];
      default: return |offset;
    endcase
  endfunction

  // Register value of a load from its 8-byte word
  function automatic xlen_t load_extract(word_t word, word_offset_t offset, mem_size_e size,
                                         logic zero_extend);
    word_t shifted;
    shifted = word >> {offset, 3'b000};
    unique case (size)
      Size1:   return zero_extend ? XLen'(shifted[7:0]) : XLen'(signed'(shifted[7:0]));
      Size2:   return zero_extend ? XLen'(shifted[15:0]) : XLen'(signed'(shifted[15:0]));
      Size4:   return zero_extend ? XLen'(shifted[31:0]) : XLen'(signed'(shifted[31:0]));
      default: return shifted;
    endcase
  endfunction

  // Value as written to memory, zero above the access size
  function automatic xlen_t size_truncate(xlen_t value, mem_size_e size);
    unique case (size)
      Size1:   return XLen'(value[7:0]);
      Size2:   return XLen'(value[15:0]);
      Size4:   return XLen'(value[31:0]);
      default: return value;
    endcase
  endfunction

  function automatic word_t merge_bytes(word_t old_word, word_t new_word, byte_mask_t mask);
    word_t result;
    for (int i = 0; i < WordBytes; i++) begin
      result[8*i+:8] = mask[i] ? new_word[8*i+:8] : old_word[8*i+:8];
    end
    return result;
  endfunction

  // New memory value of an AMO; word operands arrive sign-extended
  function automatic xlen_t amo_compute(amo_op_e op, xlen_t old_value, xlen_t operand);
    logic less_signed;
    logic less_unsigned;
    less_signed   = $signed(old_value) < $signed(operand);
    less_unsigned = old_value < operand;
    unique case (op)
      AmoSwap: return operand;
      AmoAdd:  return old_value + operand;
      AmoXor:  return old_value ^ operand;
      AmoAnd:  return old_value & operand;
      AmoOr:   return old_value | operand;
      AmoMin:  return less_signed ? old_value : operand;
      AmoMax:  return less_signed ? operand : old_value;
      AmoMinu: return less_unsigned ? old_value : operand;
      AmoMaxu: return less_unsigned ? operand : old_value;
      default: return operand;
    endcase
  endfunction

  // Tree pseudo-LRU over four ways: bit 0 picks the pair, bits 1 and 2 the way
  function automatic way_t plru_victim(plru_t plru);
    return plru[0] ? {1'b1, plru[2]} : {1'b0, plru[1]};
  endfunction

  function automatic plru_t plru_update(plru_t plru, way_t way);
    plru_t result;
    result = plru;
    result[0] = ~way[1];
    if (way[1]) begin
      result[2] = ~way[0];
    end else begin
      result[1] = ~way[0];
    end
    return result;
  endfunction

  function automatic way_t way_encode(way_mask_t mask);
    way_t result;
    result = '0;
    for (int i = NumWays - 1; i >= 0; i--) begin
      if (mask[i]) begin
        result = way_t'(i);
      end
    end
    return result;
  endfunction

endpackage
