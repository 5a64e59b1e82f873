// L1D tag and data arrays with their port arbiter

`include "mln_assert.svh"

// One client owns the arrays each cycle. Word reads return the tag row and the
// addressed word of all four ways one cycle later, where we compare the tags
// and pick the hit way. A client that needs the arrays for several cycles in a
// row (a read-modify-write or a line sequence) sets lock with its request, and
// nobody else is granted until it lets go.
module mln_lsu_dcache #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Line sequencer
    input  logic                       seq_high_req_i,
    input  logic                       seq_low_req_i,
    input  logic                       seq_lock_i,
    input  mln_lsu_pkg::array_cmd_t    seq_cmd_i,
    input  mln_lsu_pkg::state_update_t seq_update_i,
    output logic                       seq_grant_o,

    // Word clients
    input  logic                      e3_req_i,
    input  logic                      e3_lock_i,
    input  mln_lsu_pkg::word_access_t e3_access_i,
    output logic                      e3_grant_o,
    input  logic                      ptw_req_i,
    input  logic                      ptw_lock_i,
    input  mln_lsu_pkg::word_access_t ptw_access_i,
    output logic                      ptw_grant_o,
    input  logic                      drain_req_i,
    input  logic                      drain_urgent_i,
    input  logic                      drain_lock_i,
    input  mln_lsu_pkg::word_access_t drain_access_i,
    output logic                      drain_grant_o,
    input  logic                      park_req_i,
    input  mln_lsu_pkg::word_access_t park_access_i,
    output logic                      park_grant_o,
    input  logic                      e2_req_i,
    input  mln_lsu_pkg::word_access_t e2_access_i,
    output logic                      e2_grant_o,

    // The E3 op and the parked load, or the E2 op, are dropped this cycle
    input logic drop_i,
    input logic drop_e2_i,

    // Word read result
    output mln_lsu_pkg::lookup_t lookup_o,

    // Raw array outputs and line state for the sequencer
    input  mln_lsu_pkg::set_t       seq_set_i,
    output mln_lsu_pkg::tag_row_t   tag_row_o,
    output mln_lsu_pkg::data_rows_t data_rows_o,
    output mln_lsu_pkg::way_mask_t  seq_valid_o,
    output mln_lsu_pkg::way_mask_t  seq_dirty_o,
    output mln_lsu_pkg::plru_t      seq_plru_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumSets = Cfg.l1d_sets;
  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned RowWidth = SetWidth + 1;

  // Arbitration
  client_e lock_client_q;
  logic    grant_seq;
  logic    grant_e3;
  logic    grant_ptw;
  logic    grant_drain;
  logic    grant_park;
  logic    grant_e2;

  // The parked load goes ahead of E2, because a held W stops E2 from moving
  // while it keeps asking
  always_comb begin
    grant_seq   = 1'b0;
    grant_e3    = 1'b0;
    grant_ptw   = 1'b0;
    grant_drain = 1'b0;
    grant_park  = 1'b0;
    grant_e2    = 1'b0;
    if (lock_client_q == ClientSequencer && (seq_high_req_i || seq_low_req_i)) begin
      grant_seq = 1'b1;
    end else if (lock_client_q == ClientE3 && e3_req_i) begin
      grant_e3 = 1'b1;
    end else if (lock_client_q == ClientPtw && ptw_req_i) begin
      grant_ptw = 1'b1;
    end else if (lock_client_q == ClientDrain && drain_req_i) begin
      grant_drain = 1'b1;
    end else if (seq_high_req_i) begin
      grant_seq = 1'b1;
    end else if (e3_req_i) begin
      grant_e3 = 1'b1;
    end else if (seq_low_req_i) begin
      grant_seq = 1'b1;
    end else if (ptw_req_i) begin
      grant_ptw = 1'b1;
    end else if (drain_req_i && drain_urgent_i) begin
      grant_drain = 1'b1;
    end else if (park_req_i) begin
      grant_park = 1'b1;
    end else if (e2_req_i) begin
      grant_e2 = 1'b1;
    end else if (drain_req_i) begin
      grant_drain = 1'b1;
    end
  end

  assign seq_grant_o   = grant_seq;
  assign e3_grant_o    = grant_e3;
  assign ptw_grant_o   = grant_ptw;
  assign drain_grant_o = grant_drain;
  assign park_grant_o  = grant_park;
  assign e2_grant_o    = grant_e2;

  client_e      word_client;
  word_access_t word_access;

  always_comb begin
    word_client = ClientNone;
    word_access = '0;
    if (grant_e3) begin
      word_client = ClientE3;
      word_access = e3_access_i;
    end else if (grant_ptw) begin
      word_client = ClientPtw;
      word_access = ptw_access_i;
    end else if (grant_drain) begin
      word_client = ClientDrain;
      word_access = drain_access_i;
    end else if (grant_park) begin
      word_client = ClientPark;
      word_access = park_access_i;
    end else if (grant_e2) begin
      word_client = ClientE2;
      word_access = e2_access_i;
    end
  end

  client_e lock_client_d;

  always_comb begin
    lock_client_d = ClientNone;
    if (grant_seq && seq_lock_i) begin
      lock_client_d = ClientSequencer;
    end else if (grant_e3 && e3_lock_i) begin
      lock_client_d = ClientE3;
    end else if (grant_ptw && ptw_lock_i) begin
      lock_client_d = ClientPtw;
    end else if (grant_drain && drain_lock_i) begin
      lock_client_d = ClientDrain;
    end
  end

  // Array command
  array_cmd_t cmd;
  bank_t      word_bank;

  assign word_bank = word_access.word[BankWidth-1:0];

  always_comb begin
    cmd = '0;
    if (grant_seq) begin
      cmd = seq_cmd_i;
    end else if (word_client != ClientNone) begin
      cmd.set = word_access.set;
      cmd.data_half = word_access.word[WordIndexWidth-1];
      if (word_access.read) begin
        cmd.tag_req = 1'b1;
        for (int w = 0; w < NumWays; w++) begin
          cmd.data_req[w][word_bank] = 1'b1;
        end
      end else if (word_access.write) begin
        cmd.data_req[word_access.way][word_bank] = 1'b1;
        cmd.data_write = 1'b1;
        cmd.data_wdata = {NumBanks{word_access.wdata}};
      end
    end
  end

  // Tag array: all four ways of a set in one row
  logic     [SetWidth-1:0] cmd_set;
  logic     [RowWidth-1:0] cmd_row;
  tag_row_t                tag_rdata;

  assign cmd_set = cmd.set[SetWidth-1:0];
  assign cmd_row = {cmd_set, cmd.data_half};

  mln_ram_1p #(
      .Depth(NumSets),
      .Width(NumWays * TagWidth)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cmd.tag_req),
      .write_i(cmd.tag_write),
      .addr_i (cmd_set),
      .wdata_i(cmd.tag_wdata),
      .rdata_o(tag_rdata)
  );

  // Data array: four ways of four 64-bit banks, two rows per line
  data_rows_t data_rdata;

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      mln_ram_1p #(
          .Depth(2 * NumSets),
          .Width(WordWidth)
      ) u_data_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (cmd.data_req[w][b]),
          .write_i(cmd.data_write),
          .addr_i (cmd_row),
          .wdata_i(cmd.data_wdata[b]),
          .rdata_o(data_rdata[w][b])
      );
    end
  end

  assign tag_row_o   = tag_rdata;
  assign data_rows_o = data_rdata;

  // Line state flops
  way_mask_t valid_q[NumSets];
  way_mask_t dirty_q[NumSets];
  plru_t     plru_q [NumSets];

  assign seq_valid_o = valid_q[seq_set_i[SetWidth-1:0]];
  assign seq_dirty_o = dirty_q[seq_set_i[SetWidth-1:0]];
  assign seq_plru_o  = plru_q[seq_set_i[SetWidth-1:0]];

  // Lookup of the word read granted last cycle
  logic                     lookup_valid_q;
  logic                     lookup_dropped_q;
  client_e                  lookup_client_q;
  logic      [SetWidth-1:0] lookup_set_q;
  tag_t                     lookup_tag_q;
  bank_t                    lookup_bank_q;
  way_mask_t                lookup_hits;
  way_t                     lookup_way;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      lookup_hits[w] = valid_q[lookup_set_q][w] && (tag_rdata[w] == lookup_tag_q);
    end
  end

  assign lookup_way = way_encode(lookup_hits);

  always_comb begin
    lookup_o        = '0;
    lookup_o.valid  = lookup_valid_q;
    lookup_o.client = lookup_client_q;
    lookup_o.hit    = lookup_valid_q && (|lookup_hits);
    lookup_o.way    = lookup_way;
    lookup_o.word   = data_rdata[lookup_way][lookup_bank_q];
  end

  logic word_write;
  logic word_read;

  assign word_write = (word_client != ClientNone) && word_access.write;
  assign word_read  = (word_client != ClientNone) && word_access.read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_client_q   <= ClientNone;
      lookup_valid_q  <= 1'b0;
      lookup_dropped_q <= 1'b0;
      lookup_client_q <= ClientNone;
      lookup_set_q    <= '0;
      lookup_tag_q    <= '0;
      lookup_bank_q   <= '0;
      for (int s = 0; s < NumSets; s++) begin
        valid_q[s] <= '0;
        dirty_q[s] <= '0;
        plru_q[s]  <= '0;
      end
    end else begin
      lock_client_q <= lock_client_d;
      lookup_valid_q <= word_read;
      lookup_dropped_q <= (drop_i && ((word_client == ClientE3) || (word_client == ClientPark))) ||
          (drop_e2_i && (word_client == ClientE2));
      if (word_read) begin
        lookup_client_q <= word_client;
        lookup_set_q    <= word_access.set[SetWidth-1:0];
        lookup_tag_q    <= word_access.tag;
        lookup_bank_q   <= word_bank;
      end

      // Hits refresh the replacement order, except for an op that was dropped
      // as it was granted. Gating the requests instead would put the flush in
      // front of the arbiter, the array address and the store-queue search.
      if (lookup_o.hit && !lookup_dropped_q) begin
        plru_q[lookup_set_q] <= plru_update(plru_q[lookup_set_q], lookup_way);
      end

      // Word writes dirty the line
      if (word_write) begin
        dirty_q[word_access.set[SetWidth-1:0]][word_access.way] <= 1'b1;
        plru_q[word_access.set[SetWidth-1:0]] <= plru_update(
            plru_q[word_access.set[SetWidth-1:0]], word_access.way
        );
      end

      // Sequencer fills and invalidations
      if (seq_update_i.set_valid) begin
        valid_q[seq_update_i.set[SetWidth-1:0]][seq_update_i.way] <= 1'b1;
        dirty_q[seq_update_i.set[SetWidth-1:0]][seq_update_i.way] <= 1'b0;
      end
      if (seq_update_i.clear_valid) begin
        valid_q[seq_update_i.set[SetWidth-1:0]][seq_update_i.way] <= 1'b0;
        dirty_q[seq_update_i.set[SetWidth-1:0]][seq_update_i.way] <= 1'b0;
      end
      if (seq_update_i.plru_touch) begin
        plru_q[seq_update_i.set[SetWidth-1:0]] <=
            plru_update(plru_q[seq_update_i.set[SetWidth-1:0]], seq_update_i.way);
      end
    end
  end

  // Assertions
  `MLN_ASSERT_ONEHOT0(grant_onehot, {grant_seq, grant_e3, grant_ptw, grant_drain, grant_park,
                                     grant_e2}, clk_i, rst_ni)
  `MLN_ASSERT(park_reads_only, park_req_i |-> (park_access_i.read && !park_access_i.write), clk_i,
              rst_ni)
  `MLN_ASSERT_ONEHOT0(lookup_single_hit, lookup_hits & {NumWays{lookup_valid_q}}, clk_i, rst_ni)
  `MLN_ASSERT(word_access_single_kind, !(word_access.read && word_access.write), clk_i, rst_ni)
  `MLN_ASSERT(lock_owner_returns,
              (lock_client_q == ClientSequencer) |-> (seq_high_req_i || seq_low_req_i), clk_i,
              rst_ni)
  `MLN_ASSERT(update_single_kind, !(seq_update_i.set_valid && seq_update_i.clear_valid), clk_i,
              rst_ni)
  `MLN_ASSERT(no_state_update_with_word_write,
              !(word_write && (seq_update_i.set_valid || seq_update_i.clear_valid)), clk_i, rst_ni)
  `MLN_ASSERT(set_in_range, (32'(seq_set_i) < NumSets) && (32'(cmd.set) < NumSets), clk_i, rst_ni)

endmodule
