// Bi-mode direction predictor

`include "mln_assert.svh"

// The choice table, indexed by the block address, picks one of two direction
// tables indexed by address and global history. Every row holds the counters
// of the four 4-byte granules of a fetch block. Training reads the rows in
// one cycle and writes the stepped counters in the next through the write
// ports, so the lookup port is only taken for the read.
module mln_bimode (
    input logic clk_i,
    input logic rst_ni,

    // Reset values after reset
    input logic                         clear_i,
    input mln_fetch_pkg::choice_index_t clear_index_i,

    // Lookup in F1, result in F2
    input logic lookup_i,
    input logic [mln_fetch_pkg::ChoiceIndexHigh:mln_fetch_pkg::BlockOffsetWidth] lookup_pc_i,
    input mln_pkg::ghist_t lookup_history_i,
    output logic [mln_fetch_pkg::CountersPerRow-1:0] choice_taken_o,
    output logic [mln_fetch_pkg::CountersPerRow-1:0] direction_taken_o,
    output logic [mln_fetch_pkg::CountersPerRow-1:0] weak_o,

    // Training read, write in the next cycle
    input logic                     train_i,
    input mln_fetch_pkg::bp_train_t train_record_i
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  // Read port
  logic             read;
  choice_index_t    read_choice_index;
  direction_index_t read_direction_index;

  assign read = lookup_i || train_i;
  assign read_choice_index = train_i ? train_record_i.pc[ChoiceIndexHigh:BlockOffsetWidth] :
      lookup_pc_i[ChoiceIndexHigh:BlockOffsetWidth];
  assign read_direction_index = train_i ? direction_index(
      train_record_i.pc[DirectionIndexHigh:BlockOffsetWidth], train_record_i.history
  ) : direction_index(
      lookup_pc_i[DirectionIndexHigh:BlockOffsetWidth], lookup_history_i
  );

  // Write port
  logic             choice_write;
  choice_index_t    choice_write_index;
  counter_row_t     choice_wdata;
  logic             taken_bank_write;
  logic             not_taken_bank_write;
  direction_index_t direction_write_index;
  counter_row_t     direction_wdata;
  counter_row_t     taken_bank_clear_row;
  counter_row_t     not_taken_bank_clear_row;

  counter_row_t     choice_rdata;
  counter_row_t     taken_bank_rdata;
  counter_row_t     not_taken_bank_rdata;

  assign taken_bank_clear_row = {CountersPerRow{CounterWeakTaken}};
  assign not_taken_bank_clear_row = {CountersPerRow{CounterWeakNotTaken}};

  mln_ram_1r1w #(
      .Depth(ChoiceRows),
      .Width($bits(counter_row_t))
  ) u_choice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_choice_index),
      .rdata_o     (choice_rdata),
      .write_i     (choice_write),
      .write_addr_i(choice_write_index),
      .wdata_i     (choice_wdata)
  );

  mln_ram_1r1w #(
      .Depth(DirectionRows),
      .Width($bits(counter_row_t))
  ) u_taken_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_direction_index),
      .rdata_o     (taken_bank_rdata),
      .write_i     (taken_bank_write),
      .write_addr_i(direction_write_index),
      .wdata_i     (clear_i ? taken_bank_clear_row : direction_wdata)
  );

  mln_ram_1r1w #(
      .Depth(DirectionRows),
      .Width($bits(counter_row_t))
  ) u_not_taken_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_direction_index),
      .rdata_o     (not_taken_bank_rdata),
      .write_i     (not_taken_bank_write),
      .write_addr_i(direction_write_index),
      .wdata_i     (clear_i ? not_taken_bank_clear_row : direction_wdata)
  );

  // Lookup result
  always_comb begin
    for (int granule = 0; granule < CountersPerRow; granule++) begin
      counter_t direction;
      direction = choice_rdata[granule][1] ? taken_bank_rdata[granule] :
          not_taken_bank_rdata[granule];
      choice_taken_o[granule] = choice_rdata[granule][1];
      direction_taken_o[granule] = direction[1];
      weak_o[granule] = direction[1] ^ direction[0];
    end
  end

  // Training write
  logic      train_q;
  bp_train_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q  <= 1'b0;
      record_q <= '0;
    end else begin
      train_q <= train_i && train_record_i.conditional;
      if (train_i) begin
        record_q <= train_record_i;
      end
    end
  end

  granule_index_t granule;
  counter_row_t   direction_row;
  counter_t       choice_counter;
  counter_t       direction_counter;
  logic           keep_choice;

  always_comb begin
    granule = record_q.pc[BlockOffsetWidth-1:GranuleLow];
    direction_row = record_q.choice_taken ? taken_bank_rdata : not_taken_bank_rdata;
    choice_counter = choice_rdata[granule];
    direction_counter = direction_row[granule];

    // The choice stays when it was wrong but its direction table was right
    keep_choice = (record_q.choice_taken != record_q.taken) &&
        (direction_counter[1] == record_q.taken);

    choice_wdata = choice_rdata;
    if (!keep_choice) begin
      choice_wdata[granule] = counter_step(choice_counter, record_q.taken);
    end
    direction_wdata = direction_row;
    direction_wdata[granule] = counter_step(direction_counter, record_q.taken);

    choice_write_index = record_q.pc[ChoiceIndexHigh:BlockOffsetWidth];
    direction_write_index =
        direction_index(record_q.pc[DirectionIndexHigh:BlockOffsetWidth], record_q.history);
    choice_write = train_q;
    taken_bank_write = train_q && record_q.choice_taken;
    not_taken_bank_write = train_q && !record_q.choice_taken;

    if (clear_i) begin
      choice_write_index = clear_index_i;
      direction_write_index = clear_index_i[DirectionIndexWidth-1:0];
      choice_wdata = {CountersPerRow{CounterWeakNotTaken}};
      choice_write = 1'b1;
      taken_bank_write = 1'b1;
      not_taken_bank_write = 1'b1;
    end
  end

  // Target training is the BTB's business
  logic unused_record_fields;

  assign unused_record_fields = ^{
    record_q.pc[PaWidth-1:ChoiceIndexHigh+1],
    record_q.pc[GranuleLow-1:1],
    record_q.kind,
    record_q.conditional,
    record_q.allocate,
    record_q.target
  };

  // Invariants
  `MLN_ASSERT(read_single_user, !(lookup_i && train_i), clk_i, rst_ni)
  `MLN_ASSERT(no_clear_while_training, clear_i |-> !train_q && !train_i, clk_i, rst_ni)

endmodule
