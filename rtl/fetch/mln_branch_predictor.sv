// Branch predictor: BTB, bi-mode counters and their training queue

`include "mln_assert.svh"

// Resolved branches wait in a small queue and train the BTB and the counters
// through the same read port that fetch uses for lookups. A training read is
// taken in a cycle without a lookup, or forced once the queue fills up. After
// reset a walk clears the BTB and sets every counter to weak before the first
// lookup.
module mln_branch_predictor (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // Lookup in F1, result in F2
    input  logic                      lookup_want_i,
    output logic                      lookup_ready_o,
    input  logic                      lookup_i,
    input  mln_pkg::pc_t              lookup_pc_i,
    input  mln_pkg::ghist_t           lookup_history_i,
    output mln_fetch_pkg::bp_lookup_t lookup_o,

    // Resolved branches and jumps
    input mln_pkg::bp_update_t bp_update_i
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);
  localparam int unsigned ForceLevel = 2;

  typedef logic [QueueIndexWidth-1:0] queue_index_t;
  typedef logic [QueueIndexWidth:0] queue_count_t;

  // Clear walk
  logic          clearing_q;
  choice_index_t clear_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q    <= 1'b1;
      clear_index_q <= '0;
    end else if (clearing_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == choice_index_t'(ChoiceRows - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !clearing_q;

  // Training records
  bp_train_t incoming;
  logic      incoming_valid;

  always_comb begin
    incoming.pc = bp_update_i.pc[PaWidth-1:1];
    incoming.kind = bp_update_i.kind;
    incoming.conditional = bp_update_i.conditional;
    incoming.taken = bp_update_i.taken;
    incoming.allocate = bp_update_i.taken && code_addr_fits(bp_update_i.target[XLen-1:PaWidth]);
    incoming.target = code_addr_pack(bp_update_i.target[XLen-1:1]);
    incoming.choice_taken = bp_update_i.pred.choice_taken;
    incoming.history = bp_update_i.pred.history;

    // A jump found in the BTB with the right target has nothing to teach
    incoming_valid = bp_update_i.valid && (bp_update_i.conditional ||
        (bp_update_i.taken && (bp_update_i.mispredict || !bp_update_i.pred.btb_hit ||
                               (bp_update_i.pred.kind != bp_update_i.kind))));
  end

  // Training queue
  bp_train_t    [QueueDepth-1:0] queue_q;
  queue_index_t                  head_q;
  queue_index_t                  tail_q;
  queue_count_t                  count_q;
  logic                          enqueue;
  logic                          dequeue;
  bp_train_t                     head_record;

  assign head_record = queue_q[head_q];
  assign enqueue = incoming_valid && (count_q != queue_count_t'(QueueDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (enqueue) begin
        tail_q <= tail_q + 1'b1;
      end
      if (dequeue) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + queue_count_t'(enqueue) - queue_count_t'(dequeue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      queue_q[tail_q] <= incoming;
    end
  end

  // Port arbitration
  logic      btb_write_pending;
  logic      train_compare_q;
  bp_train_t compare_record_q;
  logic      hazard;
  logic      train;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_compare_q  <= 1'b0;
      compare_record_q <= '0;
    end else begin
      train_compare_q <= train;
      if (train) begin
        compare_record_q <= head_record;
      end
    end
  end

  // A read of the rows that the previous training writes would see old data.
  // The choice row index is the BTB set index, and the counters go back as
  // whole RAM rows, so rows that share a RAM row collide too.
  direction_index_t  head_direction_index;
  direction_index_t  compare_direction_index;
  bimode_ram_index_t head_choice_ram_row;
  bimode_ram_index_t compare_choice_ram_row;
  bimode_ram_index_t head_direction_ram_row;
  bimode_ram_index_t compare_direction_ram_row;

  assign head_direction_index = direction_index(
      head_record.pc[DirectionIndexHigh:BlockOffsetWidth], head_record.history
  );
  assign compare_direction_index = direction_index(
      compare_record_q.pc[DirectionIndexHigh:BlockOffsetWidth], compare_record_q.history
  );
  assign head_choice_ram_row = head_record.pc[BtbTagLow-1:BlockOffsetWidth+ChoiceSlotWidth];
  assign compare_choice_ram_row = compare_record_q.pc[BtbTagLow-1:BlockOffsetWidth+ChoiceSlotWidth];
  assign head_direction_ram_row = head_direction_index[DirectionIndexWidth-1:DirectionSlotWidth];
  assign compare_direction_ram_row =
      compare_direction_index[DirectionIndexWidth-1:DirectionSlotWidth];

  assign hazard = train_compare_q && ((head_choice_ram_row == compare_choice_ram_row) ||
                                      (head_direction_ram_row == compare_direction_ram_row));

  logic unused_direction_slots;

  assign unused_direction_slots = ^{
    head_direction_index[DirectionSlotWidth-1:0], compare_direction_index[DirectionSlotWidth-1:0]
  };

  assign train = !clearing_q && (count_q != '0) && !btb_write_pending && !hazard &&
      ((count_q >= queue_count_t'(ForceLevel)) || !lookup_want_i);
  assign dequeue = train;
  assign lookup_ready_o = !clearing_q && !btb_write_pending && !train;

  // Tables
  bp_lookup_t btb_lookup;

  mln_btb u_btb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clearing_q),
      .clear_index_i  (clear_index_q),
      .lookup_i       (lookup_i),
      .lookup_pc_i    (lookup_pc_i[PaWidth-1:BlockOffsetWidth]),
      .lookup_o       (btb_lookup),
      .train_i        (train),
      .train_record_i (head_record),
      .write_pending_o(btb_write_pending)
  );

  mln_bimode u_bimode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clearing_q),
      .clear_index_i    (clear_index_q),
      .lookup_i         (lookup_i),
      .lookup_pc_i      (lookup_pc_i[ChoiceIndexHigh:BlockOffsetWidth]),
      .lookup_history_i (lookup_history_i),
      .choice_taken_o   (lookup_o.choice_taken),
      .direction_taken_o(lookup_o.direction_taken),
      .weak_o           (lookup_o.weak_counter),
      .train_i          (train),
      .train_record_i   (head_record)
  );

  assign lookup_o.hit = btb_lookup.hit;
  assign lookup_o.position = btb_lookup.position;
  assign lookup_o.kind = btb_lookup.kind;
  assign lookup_o.target = btb_lookup.target;

  // Fields that only the pipeline's own checks use
  logic unused_update_fields;

  assign unused_update_fields = ^{
    bp_update_i.pc[0],
    bp_update_i.target[0],
    lookup_pc_i[XLen-1:PaWidth],
    lookup_pc_i[BlockOffsetWidth-1:0],
    compare_record_q.pc[PaWidth-1:BtbTagLow],
    compare_record_q.pc[BlockOffsetWidth-1:1],
    compare_record_q.kind,
    compare_record_q.conditional,
    compare_record_q.taken,
    compare_record_q.allocate,
    compare_record_q.target,
    compare_record_q.choice_taken,
    bp_update_i.compressed,
    bp_update_i.pred.taken,
    bp_update_i.pred.target,
    bp_update_i.pred.low_confidence,
    bp_update_i.pred.direction_taken,
    bp_update_i.pred.ras_pointer,
    btb_lookup.choice_taken,
    btb_lookup.direction_taken,
    btb_lookup.weak_counter
  };

  // Invariants
  `MLN_ASSERT(lookup_when_ready, lookup_i |-> lookup_ready_o && lookup_want_i, clk_i, rst_ni)
  `MLN_ASSERT(queue_bounded, count_q <= queue_count_t'(QueueDepth), clk_i, rst_ni)
  `MLN_ASSERT(dequeue_nonempty, dequeue |-> (count_q != '0), clk_i, rst_ni)
  `MLN_COVER(queue_full_drop, incoming_valid && (count_q == queue_count_t'(QueueDepth)), clk_i,
             rst_ni)
  `MLN_COVER(forced_training, train && lookup_want_i, clk_i, rst_ni)

endmodule
