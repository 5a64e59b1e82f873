// One deferred queue

`include "mln_assert.svh"

// A deferred queue in two 1R1W RAM banks, even entries in one and odd in the
// other, so that W can append two entries a cycle. Four pointers walk it in
// order: the head (oldest entry whose replay has not retired), the replay
// pointer (next entry to offer), the read pointer (next entry to read) and the
// tail. The entries between the replay and read pointers sit in a head buffer
// of three places (the head register, a skid register and the RAM output), so
// the entry offered for replay is always a flop, the read address comes from
// flops only and replay still takes one entry a cycle.
module mln_spec_dq #(
    parameter  int unsigned Entries      = 64,
    localparam int unsigned IndexWidth   = $clog2(Entries),
    localparam int unsigned PointerWidth = IndexWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Append, in program order; entry 1 is only valid with entry 0
    input logic               [1:0] append_valid_i,
    input mln_pkg::dq_entry_t [1:0] append_entry_i,

    // Replay
    output logic                     head_valid_o,
    output mln_pkg::dq_entry_t       head_entry_o,
    input  logic                     replay_take_i,
    input  logic               [1:0] retire_count_i,

    // Registered flush: clear drops every entry, rewind sends replay back to the head
    input logic rewind_i,
    input logic clear_i,

    output logic [PointerWidth-1:0] tail_o,
    output logic [PointerWidth-1:0] second_tail_o,
    output logic [PointerWidth-1:0] replay_o,
    output logic [PointerWidth-1:0] head_o,
    output logic [             1:0] room_o,
    output logic                    half_o,
    output logic                    three_quarter_o,
    output logic                    empty_o,
    output logic                    replay_empty_o
);

  localparam int unsigned BankDepth = Entries / 2;
  localparam int unsigned RowWidth = IndexWidth - 1;
  localparam int unsigned EntryWidth = $bits(mln_pkg::dq_entry_t);
  localparam int unsigned HalfEntries = Entries / 2;
  localparam int unsigned ThreeQuarterEntries = Entries - Entries / 4;

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [IndexWidth:0] count_t;

  pointer_t tail_q, tail_d;
  pointer_t replay_q, replay_d;
  pointer_t read_q, read_d;
  pointer_t head_q, head_d;

  // Tail plus one, for the second append and its tag
  pointer_t second_tail_q;

  assign tail_o        = tail_q;
  assign second_tail_o = second_tail_q;
  assign replay_o      = replay_q;
  assign head_o        = head_q;

  // Head buffer, oldest first: head register, skid register, RAM output
  logic head_valid_q, head_valid_d;
  mln_pkg::dq_entry_t head_entry_q;
  logic skid_valid_q, skid_valid_d;
  mln_pkg::dq_entry_t skid_entry_q;
  logic landing_q, landing_d;
  logic landing_bank_q;
  mln_pkg::dq_entry_t landing_entry;
  logic load_head;
  logic load_skid;
  logic read;

  // The RAM output register is the youngest place, so we read only when the
  // buffer cannot overflow whatever replay takes in this cycle
  assign read = !(head_valid_q && skid_valid_q && landing_q) && read_q != tail_q && !rewind_i &&
      !clear_i;

  // Pointers
  always_comb begin
    tail_d   = tail_q + pointer_t'(append_valid_i[0]) + pointer_t'(append_valid_i[1]);
    replay_d = replay_q + pointer_t'(replay_take_i);
    read_d   = read_q + pointer_t'(read);
    head_d   = head_q + pointer_t'(retire_count_i);
    if (rewind_i) begin
      replay_d = head_d;
      read_d   = head_d;
    end
    if (clear_i) begin
      tail_d   = '0;
      replay_d = '0;
      read_d   = '0;
      head_d   = '0;
    end
  end

  // Head buffer moves. The head register loads whenever it is taken or
  // empty, from the skid register if that is full and else from the RAM
  // output, so the take only enables the load and never steers the data.
  assign load_head = replay_take_i || !head_valid_q;
  assign load_skid = landing_q && (load_head || !skid_valid_q);

  always_comb begin
    if (load_head) begin
      head_valid_d = skid_valid_q || landing_q;
      skid_valid_d = skid_valid_q && landing_q;
      landing_d    = read;
    end else begin
      head_valid_d = 1'b1;
      skid_valid_d = skid_valid_q || landing_q;
      landing_d    = read || (landing_q && skid_valid_q);
    end
    if (rewind_i || clear_i) begin
      head_valid_d = 1'b0;
      skid_valid_d = 1'b0;
      landing_d    = 1'b0;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_entry_o = head_entry_q;

  // Room and empty flags for W and the commit, kept in flops so that every
  // check starts from a register rather than from a pointer difference
  count_t free_q, free_d;
  count_t used_d;

  always_comb begin
    free_d = free_q - count_t'(append_valid_i[0]) - count_t'(append_valid_i[1]) +
        count_t'(retire_count_i);
    if (clear_i) begin
      free_d = count_t'(Entries);
    end
  end

  assign used_d = count_t'(Entries) - free_d;

  logic [1:0] room_q;
  logic half_q;
  logic three_quarter_q;
  logic empty_q;
  logic replay_empty_q;

  assign room_o = room_q;
  assign half_o = half_q;
  assign three_quarter_o = three_quarter_q;
  assign empty_o = empty_q;
  assign replay_empty_o = replay_empty_q;

  // Next empty flags. The appends, retires and take arrive late, so they
  // only select among flags formed from this cycle's flops, and no pointer
  // sum or compare follows them. A queue is empty next when it now holds
  // exactly as many entries as this cycle removes beyond its appends.
  logic [2:0] used_drop;
  logic [2:0] pending_drop;
  logic used_one;
  logic used_two;
  logic pending_one;
  logic empty_d;
  logic replay_empty_d;

  assign used_drop = 3'(retire_count_i) - 3'(append_valid_i[0]) - 3'(append_valid_i[1]);
  assign pending_drop = 3'(replay_take_i) - 3'(append_valid_i[0]) - 3'(append_valid_i[1]);
  assign used_one = free_q == count_t'(Entries - 1);
  assign used_two = free_q == count_t'(Entries - 2);
  assign pending_one = pointer_t'(tail_q - replay_q) == pointer_t'(1);

  always_comb begin
    case (used_drop)
      3'd0: empty_d = empty_q;
      3'd1: empty_d = used_one;
      3'd2: empty_d = used_two;
      default: empty_d = 1'b0;
    endcase

    case (pending_drop)
      3'd0: replay_empty_d = replay_empty_q;
      3'd1: replay_empty_d = pending_one;
      default: replay_empty_d = 1'b0;
    endcase
    if (rewind_i) begin
      replay_empty_d = empty_d;
    end

    if (clear_i) begin
      empty_d = 1'b1;
      replay_empty_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q          <= '0;
      second_tail_q   <= pointer_t'(1);
      replay_q        <= '0;
      read_q          <= '0;
      head_q          <= '0;
      head_valid_q    <= 1'b0;
      skid_valid_q    <= 1'b0;
      landing_q       <= 1'b0;
      landing_bank_q  <= 1'b0;
      free_q          <= count_t'(Entries);
      room_q          <= 2'b11;
      half_q          <= 1'b0;
      three_quarter_q <= 1'b0;
      empty_q         <= 1'b1;
      replay_empty_q  <= 1'b1;
    end else begin
      tail_q          <= tail_d;
      second_tail_q   <= tail_d + pointer_t'(1);
      replay_q        <= replay_d;
      read_q          <= read_d;
      head_q          <= head_d;
      head_valid_q    <= head_valid_d;
      skid_valid_q    <= skid_valid_d;
      landing_q       <= landing_d;
      landing_bank_q  <= read ? read_q[0] : landing_bank_q;
      free_q          <= free_d;
      room_q          <= {free_d >= count_t'(2), free_d >= count_t'(1)};
      half_q          <= used_d >= count_t'(HalfEntries);
      three_quarter_q <= used_d >= count_t'(ThreeQuarterEntries);
      empty_q         <= empty_d;
      replay_empty_q  <= replay_empty_d;
    end
  end

  // Entry data needs no reset, it is only used behind the valid flags
  always_ff @(posedge clk_i) begin
    if (load_head) begin
      head_entry_q <= skid_valid_q ? skid_entry_q : landing_entry;
    end
    if (load_skid) begin
      skid_entry_q <= landing_entry;
    end
  end

  // Banks: entry p lives in bank p[0], row p >> 1
  pointer_t write_position[2];
  logic [1:0] bank_write;
  logic [RowWidth-1:0] bank_write_row[2];
  mln_pkg::dq_entry_t bank_write_entry[2];
  logic [EntryWidth-1:0] bank_rdata[2];
  logic [RowWidth-1:0] read_row;
  logic unused_read_lap;

  assign write_position[0] = tail_q;
  assign write_position[1] = second_tail_q;
  assign read_row = read_q[IndexWidth-1:1];
  assign unused_read_lap = read_q[PointerWidth-1];

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic first_here;
    logic bank_read;

    // The two appends always land in different banks
    assign first_here = write_position[0][0] == 1'(bank);
    assign bank_write[bank] = first_here ? append_valid_i[0] : append_valid_i[1];
    assign bank_write_row[bank] = first_here ? write_position[0][IndexWidth-1:1] :
        write_position[1][IndexWidth-1:1];
    assign bank_write_entry[bank] = first_here ? append_entry_i[0] : append_entry_i[1];

    assign bank_read = read && read_q[0] == 1'(bank);

    mln_ram_1r1w #(
        .Depth(BankDepth),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (bank_read),
        .read_addr_i (read_row),
        .rdata_o     (bank_rdata[bank]),
        .write_i     (bank_write[bank]),
        .write_addr_i(bank_write_row[bank]),
        .wdata_i     (bank_write_entry[bank])
    );
  end

  assign landing_entry = mln_pkg::dq_entry_t'(bank_rdata[landing_bank_q]);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Position of each buffered entry, and which entries are live (appended and
  // not yet retired) and taken since the last rewind. Only the checks read
  // these, so synthesis drops them.
  typedef logic [IndexWidth-1:0] index_t;

  pointer_t head_position_q;
  pointer_t skid_position_q;
  pointer_t landing_position_q;
  logic [Entries-1:0] live_q;
  logic [Entries-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_position_q    <= '0;
      skid_position_q    <= '0;
      landing_position_q <= '0;
      live_q             <= '0;
      taken_q            <= '0;
    end else begin
      if (load_head) begin
        head_position_q <= skid_valid_q ? skid_position_q : landing_position_q;
      end
      if (load_skid) begin
        skid_position_q <= landing_position_q;
      end
      if (read) begin
        landing_position_q <= read_q;
      end
      if (clear_i) begin
        live_q  <= '0;
        taken_q <= '0;
      end else begin
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (32'(retire_count_i) > slot) begin
            live_q[index_t'(head_q+pointer_t'(slot))] <= 1'b0;
          end
        end
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (append_valid_i[slot]) begin
            live_q[index_t'(tail_q+pointer_t'(slot))] <= 1'b1;
          end
        end
        if (rewind_i) begin
          taken_q <= '0;
        end else begin
          for (int unsigned slot = 0; slot < 2; slot++) begin
            if (32'(retire_count_i) > slot) begin
              taken_q[index_t'(head_q+pointer_t'(slot))] <= 1'b0;
            end
          end
          if (replay_take_i) begin
            taken_q[index_t'(replay_q)] <= 1'b1;
          end
        end
      end
    end
  end

  `MLN_ASSERT(append_in_order, append_valid_i[1] |-> append_valid_i[0], clk_i, rst_ni)
  `MLN_ASSERT(second_tail_after_tail, second_tail_q == tail_q + pointer_t'(1), clk_i, rst_ni)
  `MLN_ASSERT(free_matches_pointers, free_q == count_t'(Entries) - count_t'(tail_q - head_q),
              clk_i, rst_ni)
  `MLN_ASSERT(
      room_matches_pointers,
      room_q[0] == (32'(pointer_t'(tail_q - head_q)) < Entries) && room_q[1] == (32'(pointer_t'(tail_q - head_q)) + 2 <= Entries),
      clk_i, rst_ni)
  `MLN_ASSERT(no_overflow,
              !clear_i |-> (32'(append_valid_i[0]) + 32'(append_valid_i[1]) <= 32'(free_q)), clk_i,
              rst_ni)
  `MLN_ASSERT(take_only_offered, replay_take_i |-> head_valid_o && !rewind_i && !clear_i, clk_i,
              rst_ni)
  `MLN_ASSERT(retire_after_replay,
              !clear_i |-> 32'(retire_count_i) <= 32'(pointer_t'(replay_q - head_q)), clk_i, rst_ni)
  `MLN_ASSERT(replay_inside, pointer_t'(replay_q - head_q) <= pointer_t'(tail_q - head_q), clk_i,
              rst_ni)
  `MLN_ASSERT(read_inside, pointer_t'(read_q - replay_q) <= pointer_t'(tail_q - replay_q), clk_i,
              rst_ni)
  `MLN_ASSERT(used_bounded, 32'(pointer_t'(tail_q - head_q)) <= Entries, clk_i, rst_ni)
  `MLN_ASSERT(
      buffer_matches_pointers,
      32'(pointer_t'(read_q - replay_q)) == 32'(head_valid_q) + 32'(skid_valid_q) + 32'(landing_q),
      clk_i, rst_ni)
  `MLN_ASSERT(skid_behind_head,
              skid_valid_q |-> head_valid_q && skid_position_q == head_position_q + 1'b1, clk_i,
              rst_ni)
  `MLN_ASSERT(landing_behind_skid,
              landing_q && skid_valid_q |-> landing_position_q == skid_position_q + 1'b1, clk_i,
              rst_ni)
  `MLN_ASSERT(
      landing_behind_head,
      landing_q && head_valid_q && !skid_valid_q |-> landing_position_q == head_position_q + 1'b1,
      clk_i, rst_ni)
  `MLN_ASSERT(flags_match_pointers,
              empty_q == (tail_q == head_q) && replay_empty_q == (tail_q == replay_q), clk_i,
              rst_ni)

  // Replay keeps one entry a cycle: after a take, the next entry is offered
  // in the following cycle whenever it had been read before the take
  `MLN_ASSERT(replay_back_to_back, replay_take_i && (skid_valid_q || landing_q) |=> head_valid_o,
              clk_i, rst_ni)

  // A rewound head is offered only once it has been read again, and what is
  // offered is always the entry at the replay pointer
  `MLN_ASSERT(rewound_head_read_first, rewind_i || clear_i |=> !head_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(head_at_replay_pointer, head_valid_o |-> head_position_q == replay_q, clk_i, rst_ni)

  // Every appended entry is replayed and retired once, or cleared by a fail
  `MLN_ASSERT(append_to_free_entry, !clear_i && append_valid_i[0] |-> !live_q[index_t'(tail_q)],
              clk_i, rst_ni)
  `MLN_ASSERT(second_append_to_free_entry,
              !clear_i && append_valid_i[1] |-> !live_q[index_t'(tail_q+1'b1)], clk_i, rst_ni)
  `MLN_ASSERT(head_live, head_valid_o |-> live_q[index_t'(head_position_q)], clk_i, rst_ni)
  `MLN_ASSERT(take_once, replay_take_i |-> !taken_q[index_t'(replay_q)], clk_i, rst_ni)
  `MLN_ASSERT(
      retire_taken,
      !clear_i && retire_count_i != 2'd0 |-> live_q[index_t'(head_q)] && taken_q[index_t'(head_q)],
      clk_i, rst_ni)
  `MLN_ASSERT(
      second_retire_taken,
      !clear_i && retire_count_i == 2'd2 |-> live_q[index_t'(head_q+1'b1)] && taken_q[index_t'(head_q+1'b1)],
      clk_i, rst_ni)
  `MLN_ASSERT(live_count, $countones(live_q) == 32'(pointer_t'(tail_q - head_q)), clk_i, rst_ni)

endmodule
