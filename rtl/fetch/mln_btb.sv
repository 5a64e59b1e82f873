// Branch target buffer

`include "mln_assert.svh"

// The four ways of a set share one row of a one-port RAM. A read serves either
// a fetch lookup or a training read; a training read is followed by a compare
// cycle and, only when the row changes, a write cycle that the predictor keeps
// free of lookups. An entry matches on tag and halfword position, so several
// branches of one block can sit in different ways.
module mln_btb (
    input logic clk_i,
    input logic rst_ni,

    // Clear a row after reset
    input logic                      clear_i,
    input mln_fetch_pkg::btb_index_t clear_index_i,

    // Lookup in F1, result in F2
    input logic lookup_i,
    input logic [mln_pkg::PaWidth-1:mln_fetch_pkg::BlockOffsetWidth] lookup_pc_i,
    output mln_fetch_pkg::bp_lookup_t lookup_o,

    // Training read, compare in the next cycle, write in the one after
    input  logic                     train_i,
    input  mln_fetch_pkg::bp_train_t train_record_i,
    output logic                     write_pending_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  // RAM port
  logic       ram_req;
  logic       ram_write;
  btb_index_t ram_addr;
  btb_row_t   ram_wdata;
  btb_row_t   ram_rdata;

  logic       write_q;
  btb_index_t write_index_q;
  btb_row_t   write_row_q;

  always_comb begin
    ram_req = clear_i || write_q || lookup_i || train_i;
    ram_write = clear_i || write_q;
    ram_addr  = train_i ? train_record_i.pc[BtbTagLow-1:BlockOffsetWidth] :
        lookup_pc_i[BtbTagLow-1:BlockOffsetWidth];
    ram_wdata = write_row_q;
    if (clear_i) begin
      ram_addr  = clear_index_i;
      ram_wdata = '0;
    end else if (write_q) begin
      ram_addr = write_index_q;
    end
  end

  mln_ram_1p #(
      .Depth(BtbSets),
      .Width($bits(btb_row_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Lookup compare
  btb_tag_t lookup_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_tag_q <= '0;
    end else if (lookup_i) begin
      lookup_tag_q <= lookup_pc_i[PaWidth-1:BtbTagLow];
    end
  end

  always_comb begin
    lookup_o = '0;
    for (int way = 0; way < BtbWays; way++) begin
      lookup_o.hit[way] = ram_rdata[way].valid && (ram_rdata[way].tag == lookup_tag_q);
      lookup_o.position[way] = ram_rdata[way].position;
      lookup_o.kind[way] = ram_rdata[way].kind;
      lookup_o.target[way] = ram_rdata[way].target;
    end
  end

  // Training compare
  logic                    compare_q;
  bp_train_t               record_q;
  logic      [BtbWays-1:0] victim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= 1'b0;
      record_q  <= '0;
      victim_q  <= 4'b0001;
    end else begin
      compare_q <= train_i;
      if (train_i) begin
        record_q <= train_record_i;
      end
      if (compare_q) begin
        victim_q <= {victim_q[BtbWays-2:0], victim_q[BtbWays-1]};
      end
    end
  end

  logic       [BtbWays-1:0] same_branch;
  logic       [BtbWays-1:0] free_way;
  logic       [BtbWays-1:0] replace_way;
  logic                     row_changes;
  btb_entry_t               new_entry;
  btb_row_t                 new_row;

  always_comb begin
    new_entry.valid = 1'b1;
    new_entry.tag = record_q.pc[PaWidth-1:BtbTagLow];
    new_entry.position = record_q.pc[BlockOffsetWidth-1:1];
    new_entry.kind = record_q.kind;
    new_entry.target = record_q.target;

    for (int way = 0; way < BtbWays; way++) begin
      same_branch[way] = ram_rdata[way].valid && (ram_rdata[way].tag == new_entry.tag) &&
          (ram_rdata[way].position == new_entry.position);
      free_way[way] = !ram_rdata[way].valid;
    end

    // Refresh the entry of this branch, else take the first free way, else
    // the rotating victim
    replace_way = '0;
    if (|same_branch) begin
      replace_way = same_branch & ~(same_branch - 1'b1);
    end else if (|free_way) begin
      replace_way = free_way & ~(free_way - 1'b1);
    end else begin
      replace_way = victim_q;
    end

    row_changes = 1'b0;
    new_row = ram_rdata;
    for (int way = 0; way < BtbWays; way++) begin
      if (replace_way[way]) begin
        new_row[way] = new_entry;
        if (same_branch[way]) begin
          // A not-taken branch leaves its entry as it is
          row_changes = record_q.allocate && ((ram_rdata[way].kind != record_q.kind) ||
                                              (ram_rdata[way].target != record_q.target));
        end else begin
          row_changes = record_q.allocate;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      write_index_q <= '0;
      write_row_q   <= '0;
    end else begin
      write_q <= compare_q && row_changes;
      if (compare_q && row_changes) begin
        write_index_q <= record_q.pc[BtbTagLow-1:BlockOffsetWidth];
        write_row_q   <= new_row;
      end
    end
  end

  assign write_pending_o = write_q;

  // Direction training is the bi-mode tables' business
  logic unused_record_fields;

  assign unused_record_fields = ^{
    record_q.conditional, record_q.taken, record_q.choice_taken, record_q.history
  };

  // Invariants
  `MLN_ASSERT(port_single_user, $onehot0({clear_i, write_q, lookup_i, train_i}), clk_i, rst_ni)
  `MLN_ASSERT_ONEHOT0(replace_onehot, replace_way, clk_i, rst_ni)
  `MLN_ASSERT(victim_onehot, $onehot(victim_q), clk_i, rst_ni)
  `MLN_ASSERT(no_double_entry, compare_q |-> $onehot0(same_branch), clk_i, rst_ni)

endmodule
