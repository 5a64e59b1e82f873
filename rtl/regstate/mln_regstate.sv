// Checkpointed register state of one register class

`include "mln_assert.svh"

// Holds the working (WRF), behind-thread (BRF), architectural (ARF) and, with
// two checkpoints, checkpoint (CPF) files in flops. The ahead thread writes the
// WRF and marks a deferred destination NA with its producer tag; a replay
// writes the BRF and merges into the WRF and CPF where the register is still NA
// with the same tag. Take, commit and restore each copy a whole file in one
// cycle, and each loads the next-state value of its source so that a write or
// merge of the same cycle is never lost.
module mln_regstate #(
    parameter  int unsigned NumCheckpoints = 2,
    parameter  bit          HasZero        = 1'b1,
    parameter  int unsigned NumReadPorts   = 4,
    parameter  int unsigned NumWritePorts  = 2,
    parameter  int unsigned Width          = mln_pkg::XLen,
    localparam int unsigned NumRegisters   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue reads the WRF for the ahead thread and the BRF for replays
    input  logic                                     read_behind_i,
    input  mln_pkg::reg_index_t [NumReadPorts-1:0]   read_addr_i,
    output logic                [NumReadPorts-1:0][Width-1:0] read_data_o,
    output logic                [NumReadPorts-1:0]   read_na_o,

    // Ahead-thread writes at W: a value, or NA with the producer tag
    input logic                [NumWritePorts-1:0]            write_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0]            write_addr_i,
    input logic                [NumWritePorts-1:0][Width-1:0] write_data_i,
    input logic                [NumWritePorts-1:0]            write_na_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0]            write_tag_i,

    // Replay results
    input logic                [NumWritePorts-1:0]            merge_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0]            merge_addr_i,
    input logic                [NumWritePorts-1:0][Width-1:0] merge_data_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0]            merge_tag_i,

    // Copies. Ahead writes on ports not in take_include_i belong to the new
    // epoch and stay out of the checkpoint.
    input logic                     take_arf_i,
    input logic                     take_cpf_i,
    input logic [NumWritePorts-1:0] take_include_i,
    input logic                     commit_i,
    input logic                     restore_arf_i,
    input logic                     restore_cpf_i,

    // NA state for the invariant checks
    output logic             [NumRegisters-1:0] wrf_na_o,
    output mln_pkg::na_tag_t [NumRegisters-1:0] wrf_tag_o,
    output logic             [NumRegisters-1:0] cpf_na_o,
    output mln_pkg::na_tag_t [NumRegisters-1:0] cpf_tag_o
);

  localparam int unsigned FirstRegister = HasZero ? 1 : 0;

  typedef logic [Width-1:0] value_t;

  value_t wrf_q[NumRegisters];
  value_t brf_q[NumRegisters];
  value_t arf_q[NumRegisters];
  value_t cpf_q[NumRegisters];
  logic wrf_na_q[NumRegisters];
  logic cpf_na_q[NumRegisters];
  mln_pkg::na_tag_t wrf_tag_q[NumRegisters];
  mln_pkg::na_tag_t cpf_tag_q[NumRegisters];

  // Next-state values of the WRF and CPF, before any copy
  value_t wrf_next[NumRegisters];
  value_t wrf_taken[NumRegisters];
  value_t cpf_next[NumRegisters];
  logic wrf_na_next[NumRegisters];
  logic wrf_na_taken[NumRegisters];
  logic cpf_na_next[NumRegisters];
  mln_pkg::na_tag_t wrf_tag_next[NumRegisters];
  mln_pkg::na_tag_t wrf_tag_taken[NumRegisters];
  mln_pkg::na_tag_t cpf_tag_next[NumRegisters];

  for (genvar index = 0; index < NumRegisters; index++) begin : gen_next
    always_comb begin
      wrf_next[index] = wrf_q[index];
      wrf_na_next[index] = wrf_na_q[index];
      wrf_tag_next[index] = wrf_tag_q[index];
      cpf_next[index] = cpf_q[index];
      cpf_na_next[index] = cpf_na_q[index];
      cpf_tag_next[index] = cpf_tag_q[index];

      // Merges first, so that an ahead write of the same cycle wins
      for (int unsigned port = 0; port < NumWritePorts; port++) begin
        if (merge_valid_i[port] && merge_addr_i[port] == mln_pkg::reg_index_t'(index)) begin
          if (wrf_na_q[index] && wrf_tag_q[index] == merge_tag_i[port]) begin
            wrf_next[index] = merge_data_i[port];
            wrf_na_next[index] = 1'b0;
          end
          if (cpf_na_q[index] && cpf_tag_q[index] == merge_tag_i[port]) begin
            cpf_next[index] = merge_data_i[port];
            cpf_na_next[index] = 1'b0;
          end
        end
      end

      // The take sees the older ahead writes only
      wrf_taken[index] = wrf_next[index];
      wrf_na_taken[index] = wrf_na_next[index];
      wrf_tag_taken[index] = wrf_tag_next[index];
      for (int unsigned port = 0; port < NumWritePorts; port++) begin
        if (write_valid_i[port] && write_addr_i[port] == mln_pkg::reg_index_t'(index)) begin
          wrf_next[index] = write_data_i[port];
          wrf_na_next[index] = write_na_i[port];
          wrf_tag_next[index] = write_tag_i[port];
          if (take_include_i[port]) begin
            wrf_taken[index] = write_data_i[port];
            wrf_na_taken[index] = write_na_i[port];
            wrf_tag_taken[index] = write_tag_i[port];
          end
        end
      end
    end
  end

  // Register files
  for (genvar index = FirstRegister; index < NumRegisters; index++) begin : gen_register
    // WRF
    always_ff @(posedge clk_i) begin
      if (restore_cpf_i) begin
        wrf_q[index] <= cpf_next[index];
      end else if (restore_arf_i) begin
        wrf_q[index] <= arf_q[index];
      end else begin
        wrf_q[index] <= wrf_next[index];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wrf_na_q[index]  <= 1'b0;
        wrf_tag_q[index] <= '0;
      end else if (restore_cpf_i) begin
        wrf_na_q[index]  <= cpf_na_next[index];
        wrf_tag_q[index] <= cpf_tag_next[index];
      end else if (restore_arf_i) begin
        wrf_na_q[index]  <= 1'b0;
        wrf_tag_q[index] <= '0;
      end else begin
        wrf_na_q[index]  <= wrf_na_next[index];
        wrf_tag_q[index] <= wrf_tag_next[index];
      end
    end

    // BRF, the last replay result of each register
    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < NumWritePorts; port++) begin
        if (merge_valid_i[port] && merge_addr_i[port] == mln_pkg::reg_index_t'(index)) begin
          brf_q[index] <= merge_data_i[port];
        end
      end
    end

    // ARF, committed state only
    always_ff @(posedge clk_i) begin
      if (take_arf_i) begin
        arf_q[index] <= wrf_taken[index];
      end else if (commit_i) begin
        arf_q[index] <= cpf_next[index];
      end
    end
  end

  if (HasZero) begin : gen_zero
    assign wrf_q[0] = '0;
    assign brf_q[0] = '0;
    assign arf_q[0] = '0;
    assign wrf_na_q[0] = 1'b0;
    assign wrf_tag_q[0] = '0;
  end

  // CPF, with its NA bits and tags
  if (NumCheckpoints > 1) begin : gen_cpf
    for (genvar index = FirstRegister; index < NumRegisters; index++) begin : gen_register
      always_ff @(posedge clk_i) begin
        if (take_cpf_i) begin
          cpf_q[index] <= wrf_taken[index];
        end else begin
          cpf_q[index] <= cpf_next[index];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cpf_na_q[index]  <= 1'b0;
          cpf_tag_q[index] <= '0;
        end else if (take_cpf_i) begin
          cpf_na_q[index]  <= wrf_na_taken[index];
          cpf_tag_q[index] <= wrf_tag_taken[index];
        end else if (restore_arf_i) begin
          cpf_na_q[index]  <= 1'b0;
          cpf_tag_q[index] <= '0;
        end else begin
          cpf_na_q[index]  <= cpf_na_next[index];
          cpf_tag_q[index] <= cpf_tag_next[index];
        end
      end
    end

    if (HasZero) begin : gen_zero
      assign cpf_q[0] = '0;
      assign cpf_na_q[0] = 1'b0;
      assign cpf_tag_q[0] = '0;
    end
  end else begin : gen_no_cpf
    for (genvar index = 0; index < NumRegisters; index++) begin : gen_register
      assign cpf_q[index] = '0;
      assign cpf_na_q[index] = 1'b0;
      assign cpf_tag_q[index] = '0;
    end

    logic unused_cpf;
    always_comb begin
      unused_cpf = take_cpf_i ^ restore_cpf_i;
      for (int unsigned index = 0; index < NumRegisters; index++) begin
        unused_cpf = unused_cpf ^ wrf_na_taken[index] ^ (^wrf_tag_taken[index]);
      end
    end
  end

  // Read ports
  for (genvar port = 0; port < NumReadPorts; port++) begin : gen_read
    assign read_data_o[port] = read_behind_i ? brf_q[read_addr_i[port]] : wrf_q[read_addr_i[port]];
    assign read_na_o[port] = !read_behind_i && wrf_na_q[read_addr_i[port]];
  end

  for (genvar index = 0; index < NumRegisters; index++) begin : gen_state
    assign wrf_na_o[index]  = wrf_na_q[index];
    assign wrf_tag_o[index] = wrf_tag_q[index];
    assign cpf_na_o[index]  = cpf_na_q[index];
    assign cpf_tag_o[index] = cpf_tag_q[index];
  end

  // Copies never meet, and a take never meets a restore
  `MLN_ASSERT(one_restore, !(restore_arf_i && restore_cpf_i), clk_i, rst_ni)
  `MLN_ASSERT(take_not_with_restore, (take_arf_i || take_cpf_i) |-> !(restore_arf_i || restore_cpf_i),
              clk_i, rst_ni)
  `MLN_ASSERT(commit_not_with_take_arf, !(commit_i && take_arf_i), clk_i, rst_ni)
  if (NumCheckpoints < 2) begin : gen_no_cpf_check
    `MLN_ASSERT(cpf_copies_need_cpf, !(take_cpf_i || restore_cpf_i || commit_i), clk_i, rst_ni)
  end
  `MLN_ASSERT(arf_restore_clears_na, $past(restore_arf_i) |-> wrf_na_o == '0, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(write_valid_known, write_valid_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(merge_valid_known, merge_valid_i, clk_i, rst_ni)
  for (genvar port = 0; port < NumWritePorts; port++) begin : gen_write_check
    `MLN_ASSERT(write_addr_known, write_valid_i[port] |-> !$isunknown(write_addr_i[port]), clk_i,
                rst_ni)
    `MLN_ASSERT(merge_addr_known, merge_valid_i[port] |-> !$isunknown(merge_addr_i[port]), clk_i,
                rst_ni)
  end

endmodule
