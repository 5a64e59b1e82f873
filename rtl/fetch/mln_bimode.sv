// Bi-mode direction predictor

`include "mln_assert.svh"

// The choice table, indexed by the block address, picks one of two direction
// tables indexed by address and global history. Every table row holds the
// counters of the four 4-byte granules of a fetch block. The choice table sits
// in one 64 x 64 RAM, eight rows to a RAM row, and the two direction tables
// share another, with four rows of each side by side. Training reads the RAM
// rows in one cycle and writes them back with one counter stepped in the next,
// so the lookup port is only taken for the read.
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

  // Slots of the rows read, for the result and the write-back
  choice_slot_t    choice_slot_q;
  direction_slot_t direction_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_slot_q    <= '0;
      direction_slot_q <= '0;
    end else if (read) begin
      choice_slot_q    <= read_choice_index[ChoiceSlotWidth-1:0];
      direction_slot_q <= read_direction_index[DirectionSlotWidth-1:0];
    end
  end

  // RAMs
  logic               choice_write;
  bimode_ram_index_t  choice_write_index;
  choice_ram_row_t    choice_wdata;
  choice_ram_row_t    choice_rdata;
  logic               direction_write;
  bimode_ram_index_t  direction_write_index;
  direction_ram_row_t direction_wdata;
  direction_ram_row_t direction_rdata;

  mln_ram_1r1w #(
      .Depth(BimodeRamRows),
      .Width(BimodeRamRowWidth)
  ) u_choice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_choice_index[ChoiceIndexWidth-1:ChoiceSlotWidth]),
      .rdata_o     (choice_rdata),
      .write_i     (choice_write),
      .write_addr_i(choice_write_index),
      .wdata_i     (choice_wdata)
  );

  mln_ram_1r1w #(
      .Depth(BimodeRamRows),
      .Width(BimodeRamRowWidth)
  ) u_direction (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_direction_index[DirectionIndexWidth-1:DirectionSlotWidth]),
      .rdata_o     (direction_rdata),
      .write_i     (direction_write),
      .write_addr_i(direction_write_index),
      .wdata_i     (direction_wdata)
  );

  // Rows read
  counter_row_t    choice_row;
  direction_pair_t direction_pair;

  assign choice_row = choice_rdata[choice_slot_q];
  assign direction_pair = direction_rdata[direction_slot_q];

  // Lookup result
  always_comb begin
    for (int granule = 0; granule < CountersPerRow; granule++) begin
      counter_t direction;
      direction = choice_row[granule][1] ? direction_pair.taken_bank[granule] :
          direction_pair.not_taken_bank[granule];
      choice_taken_o[granule] = choice_row[granule][1];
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

  granule_index_t   granule;
  direction_index_t record_direction_index;
  counter_row_t     direction_row;
  counter_t         choice_counter;
  counter_t         direction_counter;
  logic             keep_choice;
  counter_row_t     choice_row_next;
  counter_row_t     direction_row_next;
  direction_pair_t  direction_pair_next;

  always_comb begin
    granule = record_q.pc[BlockOffsetWidth-1:GranuleLow];
    record_direction_index =
        direction_index(record_q.pc[DirectionIndexHigh:BlockOffsetWidth], record_q.history);
    direction_row = record_q.choice_taken ? direction_pair.taken_bank :
        direction_pair.not_taken_bank;
    choice_counter = choice_row[granule];
    direction_counter = direction_row[granule];

    // The choice stays when it was wrong but its direction table was right
    keep_choice = (record_q.choice_taken != record_q.taken) &&
        (direction_counter[1] == record_q.taken);

    choice_row_next = choice_row;
    if (!keep_choice) begin
      choice_row_next[granule] = counter_step(choice_counter, record_q.taken);
    end
    direction_row_next = direction_row;
    direction_row_next[granule] = counter_step(direction_counter, record_q.taken);
    direction_pair_next = direction_pair;
    if (record_q.choice_taken) begin
      direction_pair_next.taken_bank = direction_row_next;
    end else begin
      direction_pair_next.not_taken_bank = direction_row_next;
    end

    // The other rows of the RAM rows go back as they were read
    choice_wdata = choice_rdata;
    choice_wdata[choice_slot_q] = choice_row_next;
    direction_wdata = direction_rdata;
    direction_wdata[direction_slot_q] = direction_pair_next;

    choice_write_index = record_q.pc[ChoiceIndexHigh:BlockOffsetWidth+ChoiceSlotWidth];
    direction_write_index = record_direction_index[DirectionIndexWidth-1:DirectionSlotWidth];
    choice_write = train_q;
    direction_write = train_q;

    if (clear_i) begin
      choice_write_index = clear_index_i[BimodeRamIndexWidth-1:0];
      direction_write_index = clear_index_i[BimodeRamIndexWidth-1:0];
      choice_wdata = {(BimodeRamRowWidth / 2) {CounterWeakNotTaken}};
      direction_wdata = {(1 << DirectionSlotWidth) {
                          {CountersPerRow{CounterWeakTaken}}, {CountersPerRow{CounterWeakNotTaken}}
                        }};
      choice_write = 1'b1;
      direction_write = 1'b1;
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
    record_q.target,
    clear_index_i[ChoiceIndexWidth-1:BimodeRamIndexWidth]
  };

  // Invariants
  `MLN_ASSERT(read_single_user, !(lookup_i && train_i), clk_i, rst_ni)
  `MLN_ASSERT(no_clear_while_training, clear_i |-> !train_q && !train_i, clk_i, rst_ni)
  `MLN_ASSERT(
      write_back_slots,
      train_q |-> (choice_slot_q == record_q.pc[BlockOffsetWidth+ChoiceSlotWidth-1:BlockOffsetWidth]) && (direction_slot_q == record_direction_index[DirectionSlotWidth-1:0]),
      clk_i, rst_ni)

endmodule
