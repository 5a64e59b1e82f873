// One deferred queue

`include "mln_assert.svh"

// A deferred queue in two 1R1W RAM banks, even entries in one and odd in the
// other, so that W can append two entries a cycle. Three pointers walk it in
// order: the tail, the replay pointer (next entry to issue) and the head
// (oldest entry whose replay has not retired). The entry at the replay pointer
// is read one cycle ahead and shown on head_entry_o once it is in the RAM.
module mln_spec_dq #(
    parameter  int unsigned Entries      = 64,
    localparam int unsigned IndexWidth   = $clog2(Entries),
    localparam int unsigned PointerWidth = IndexWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Append, in program order; entry 1 is only valid with entry 0
    input logic                      [1:0] append_valid_i,
    input mln_pkg::dq_entry_t        [1:0] append_entry_i,

    // Replay
    output logic                           head_valid_o,
    output mln_pkg::dq_entry_t             head_entry_o,
    input  logic                           replay_take_i,
    input  logic                     [1:0] retire_count_i,

    // Fail: clear drops every entry, rewind sends replay back to the head
    input logic rewind_i,
    input logic clear_i,

    output logic [PointerWidth-1:0] tail_o,
    output logic [PointerWidth-1:0] replay_o,
    output logic [PointerWidth-1:0] head_o,
    output logic [  IndexWidth:0]   free_o,
    output logic                    empty_o,
    output logic                    replay_empty_o
);

  localparam int unsigned BankDepth = Entries / 2;
  localparam int unsigned RowWidth = IndexWidth - 1;
  localparam int unsigned EntryWidth = $bits(mln_pkg::dq_entry_t);

  typedef logic [PointerWidth-1:0] pointer_t;

  pointer_t tail_q, tail_d;
  pointer_t replay_q, replay_d;
  pointer_t head_q, head_d;
  logic head_valid_q;

  // Free entries kept in a flop, so that the room check at W starts from a
  // register rather than from the pointer difference
  typedef logic [IndexWidth:0] count_t;

  count_t free_q, free_d;

  assign free_o = free_q;
  assign empty_o = tail_q == head_q;
  assign replay_empty_o = tail_q == replay_q;
  assign tail_o = tail_q;
  assign replay_o = replay_q;
  assign head_o = head_q;

  // Pointers
  always_comb begin
    tail_d = tail_q + pointer_t'(append_valid_i[0]) + pointer_t'(append_valid_i[1]);
    replay_d = replay_q + pointer_t'(replay_take_i);
    head_d = head_q + pointer_t'(retire_count_i);
    if (rewind_i) begin
      replay_d = head_d;
    end
    if (clear_i) begin
      tail_d   = '0;
      replay_d = '0;
      head_d   = '0;
    end
  end

  always_comb begin
    free_d = free_q - count_t'(append_valid_i[0]) - count_t'(append_valid_i[1]) +
        count_t'(retire_count_i);
    if (clear_i) begin
      free_d = count_t'(Entries);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      replay_q     <= '0;
      head_q       <= '0;
      head_valid_q <= 1'b0;
      free_q       <= count_t'(Entries);
    end else begin
      tail_q       <= tail_d;
      replay_q     <= replay_d;
      head_q       <= head_d;
      head_valid_q <= !clear_i && (replay_d != tail_q);
      free_q       <= free_d;
    end
  end

  // Banks: entry p lives in bank p[0], row p >> 1
  pointer_t write_position[2];
  logic [1:0] bank_write;
  logic [RowWidth-1:0] bank_write_row[2];
  mln_pkg::dq_entry_t bank_write_entry[2];
  logic [EntryWidth-1:0] bank_rdata[2];
  logic head_bank_q;

  assign write_position[0] = tail_q;
  assign write_position[1] = tail_q + pointer_t'(1);

  // Replay takes one entry a cycle, so only the bank that holds the entry at
  // the replay pointer is read
  logic [RowWidth-1:0] read_row;
  logic unused_replay_lap;

  assign read_row = replay_d[IndexWidth-1:1];
  assign unused_replay_lap = replay_d[PointerWidth-1];

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic first_here;
    logic bank_read;

    // The two appends always land in different banks
    assign first_here = write_position[0][0] == 1'(bank);
    assign bank_write[bank] = first_here ? append_valid_i[0] : append_valid_i[1];
    assign bank_write_row[bank] = first_here ? write_position[0][IndexWidth-1:1] :
        write_position[1][IndexWidth-1:1];
    assign bank_write_entry[bank] = first_here ? append_entry_i[0] : append_entry_i[1];

    assign bank_read = replay_d[0] == 1'(bank);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_bank_q <= 1'b0;
    end else begin
      head_bank_q <= replay_d[0];
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_entry_o = mln_pkg::dq_entry_t'(bank_rdata[head_bank_q]);

  // Queue checks
  `MLN_ASSERT(append_in_order, append_valid_i[1] |-> append_valid_i[0], clk_i, rst_ni)
  `MLN_ASSERT(free_matches_pointers, free_q == count_t'(Entries) - count_t'(tail_q - head_q),
              clk_i, rst_ni)
  `MLN_ASSERT(no_overflow, !clear_i |-> (32'(append_valid_i[0]) + 32'(append_valid_i[1]) <= 32'(free_o)),
              clk_i, rst_ni)
  `MLN_ASSERT(replay_after_append, replay_take_i |-> head_valid_q && !replay_empty_o, clk_i, rst_ni)
  `MLN_ASSERT(retire_after_replay, !clear_i |-> 32'(retire_count_i) <= 32'(pointer_t'(replay_q - head_q)),
              clk_i, rst_ni)
  `MLN_ASSERT(replay_inside, pointer_t'(replay_q - head_q) <= pointer_t'(tail_q - head_q), clk_i,
              rst_ni)
  `MLN_ASSERT(used_bounded, 32'(pointer_t'(tail_q - head_q)) <= Entries, clk_i, rst_ni)
  `MLN_ASSERT(head_valid_means_written, head_valid_q |-> replay_q != tail_q, clk_i, rst_ni)

endmodule
