// Register state control: NA bits, producer tags and the load selects

`include "mln_assert.svh"

// Keeps the NA bits and producer tags of the WRF and CPF and decides, for
// every register of every file, where its next value comes from. The decision
// is sent to the value slices as one-hot selects, one set per register, with
// no select set when the register holds. A port that writes a register twice
// in one cycle is resolved here by port order, the higher port winning, and a
// merge only applies where the register is still NA with the merge's tag.
module mln_regstate_control #(
    parameter  int unsigned NumCheckpoints = 2,
    parameter  bit          HasZero        = 1'b1,
    parameter  int unsigned NumReadPorts   = 4,
    parameter  int unsigned NumWritePorts  = 2,
    localparam int unsigned NumRegisters   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                   read_behind_i,
    input  mln_pkg::reg_index_t [NumReadPorts-1:0] read_addr_i,
    output logic                [NumReadPorts-1:0] read_na_o,

    input logic                [NumWritePorts-1:0] write_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] write_addr_i,
    input logic                [NumWritePorts-1:0] write_na_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0] write_tag_i,

    input logic                [NumWritePorts-1:0] merge_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] merge_addr_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0] merge_tag_i,

    input logic                     take_arf_i,
    input logic                     take_cpf_i,
    input logic [NumWritePorts-1:0] take_include_i,
    input logic                     commit_i,
    input logic                     restore_arf_i,
    input logic                     restore_cpf_i,

    output logic [NumRegisters-1:0][NumWritePorts-1:0] wrf_write_select_o,
    output logic [NumRegisters-1:0][NumWritePorts-1:0] wrf_merge_select_o,
    output logic [NumRegisters-1:0]                    wrf_from_arf_o,
    output logic [NumRegisters-1:0]                    wrf_from_cpf_o,

    output logic [NumRegisters-1:0][NumWritePorts-1:0] brf_merge_select_o,

    output logic [NumRegisters-1:0][NumWritePorts-1:0] arf_write_select_o,
    output logic [NumRegisters-1:0][NumWritePorts-1:0] arf_merge_select_o,
    output logic [NumRegisters-1:0]                    arf_from_wrf_o,
    output logic [NumRegisters-1:0]                    arf_from_cpf_o,

    output logic [NumRegisters-1:0][NumWritePorts-1:0] cpf_write_select_o,
    output logic [NumRegisters-1:0][NumWritePorts-1:0] cpf_merge_select_o,
    output logic [NumRegisters-1:0]                    cpf_from_wrf_o,

    output logic             [NumRegisters-1:0] wrf_na_o,
    output mln_pkg::na_tag_t [NumRegisters-1:0] wrf_tag_o,
    output logic             [NumRegisters-1:0] cpf_na_o,
    output mln_pkg::na_tag_t [NumRegisters-1:0] cpf_tag_o
);

  localparam int unsigned FirstRegister = HasZero ? 1 : 0;

  typedef logic [NumWritePorts-1:0] port_mask_t;

  logic wrf_na_q[NumRegisters];
  logic cpf_na_q[NumRegisters];
  mln_pkg::na_tag_t wrf_tag_q[NumRegisters];
  mln_pkg::na_tag_t cpf_tag_q[NumRegisters];

  // Next-state NA bits and tags, before any copy
  logic wrf_na_next[NumRegisters];
  logic wrf_na_taken[NumRegisters];
  logic cpf_na_next[NumRegisters];
  mln_pkg::na_tag_t wrf_tag_next[NumRegisters];
  mln_pkg::na_tag_t wrf_tag_taken[NumRegisters];
  mln_pkg::na_tag_t cpf_tag_next[NumRegisters];

  // Keeps the highest set bit, the port that wins when several hit
  function automatic port_mask_t last_port(input port_mask_t hits);
    port_mask_t winner;
    winner = '0;
    for (int unsigned port = 0; port < NumWritePorts; port++) begin
      if (hits[port]) begin
        winner = '0;
        winner[port] = 1'b1;
      end
    end
    return winner;
  endfunction

  for (genvar index = 0; index < NumRegisters; index++) begin : gen_next
    port_mask_t write_hit;
    port_mask_t write_taken_hit;
    port_mask_t merge_hit;
    port_mask_t wrf_merge_hit;
    port_mask_t cpf_merge_hit;

    // Port hits
    always_comb begin
      for (int unsigned port = 0; port < NumWritePorts; port++) begin
        write_hit[port] = write_valid_i[port] && write_addr_i[port] == mln_pkg::reg_index_t'(index);
        merge_hit[port] = merge_valid_i[port] && merge_addr_i[port] == mln_pkg::reg_index_t'(index);
        wrf_merge_hit[port] = merge_hit[port] && wrf_na_q[index]
            && wrf_tag_q[index] == merge_tag_i[port];
        cpf_merge_hit[port] = merge_hit[port] && cpf_na_q[index]
            && cpf_tag_q[index] == merge_tag_i[port];
      end
      write_taken_hit = write_hit & take_include_i;
    end

    // NA bits and tags. Merges come first, so that an ahead write of the same
    // cycle wins, and the take sees the older ahead writes only.
    always_comb begin
      wrf_na_next[index]  = wrf_na_q[index];
      wrf_tag_next[index] = wrf_tag_q[index];
      cpf_na_next[index]  = cpf_na_q[index];
      cpf_tag_next[index] = cpf_tag_q[index];
      if (|wrf_merge_hit) begin
        wrf_na_next[index] = 1'b0;
      end
      if (|cpf_merge_hit) begin
        cpf_na_next[index] = 1'b0;
      end

      wrf_na_taken[index]  = wrf_na_next[index];
      wrf_tag_taken[index] = wrf_tag_next[index];
      for (int unsigned port = 0; port < NumWritePorts; port++) begin
        if (write_hit[port]) begin
          wrf_na_next[index]  = write_na_i[port];
          wrf_tag_next[index] = write_tag_i[port];
        end
        if (write_taken_hit[port]) begin
          wrf_na_taken[index]  = write_na_i[port];
          wrf_tag_taken[index] = write_tag_i[port];
        end
      end
    end

    // Value selects
    if (index >= FirstRegister) begin : gen_select
      always_comb begin
        wrf_write_select_o[index] = '0;
        wrf_merge_select_o[index] = '0;
        wrf_from_arf_o[index] = 1'b0;
        wrf_from_cpf_o[index] = 1'b0;
        if (restore_cpf_i) begin
          wrf_merge_select_o[index] = last_port(cpf_merge_hit);
          wrf_from_cpf_o[index] = !(|cpf_merge_hit);
        end else if (restore_arf_i) begin
          wrf_from_arf_o[index] = 1'b1;
        end else if (|write_hit) begin
          wrf_write_select_o[index] = last_port(write_hit);
        end else begin
          wrf_merge_select_o[index] = last_port(wrf_merge_hit);
        end
      end

      assign brf_merge_select_o[index] = last_port(merge_hit);

      always_comb begin
        arf_write_select_o[index] = '0;
        arf_merge_select_o[index] = '0;
        arf_from_wrf_o[index] = 1'b0;
        arf_from_cpf_o[index] = 1'b0;
        if (take_arf_i) begin
          if (|write_taken_hit) begin
            arf_write_select_o[index] = last_port(write_taken_hit);
          end else begin
            arf_merge_select_o[index] = last_port(wrf_merge_hit);
            arf_from_wrf_o[index] = !(|wrf_merge_hit);
          end
        end else if (commit_i) begin
          arf_merge_select_o[index] = last_port(cpf_merge_hit);
          arf_from_cpf_o[index] = !(|cpf_merge_hit);
        end
      end

      if (NumCheckpoints > 1) begin : gen_cpf_select
        always_comb begin
          cpf_write_select_o[index] = '0;
          cpf_merge_select_o[index] = '0;
          cpf_from_wrf_o[index] = 1'b0;
          if (take_cpf_i) begin
            if (|write_taken_hit) begin
              cpf_write_select_o[index] = last_port(write_taken_hit);
            end else begin
              cpf_merge_select_o[index] = last_port(wrf_merge_hit);
              cpf_from_wrf_o[index] = !(|wrf_merge_hit);
            end
          end else begin
            cpf_merge_select_o[index] = last_port(cpf_merge_hit);
          end
        end
      end else begin : gen_no_cpf_select
        assign cpf_write_select_o[index] = '0;
        assign cpf_merge_select_o[index] = '0;
        assign cpf_from_wrf_o[index] = 1'b0;
      end
    end else begin : gen_zero_select
      assign wrf_write_select_o[index] = '0;
      assign wrf_merge_select_o[index] = '0;
      assign wrf_from_arf_o[index] = 1'b0;
      assign wrf_from_cpf_o[index] = 1'b0;
      assign brf_merge_select_o[index] = '0;
      assign arf_write_select_o[index] = '0;
      assign arf_merge_select_o[index] = '0;
      assign arf_from_wrf_o[index] = 1'b0;
      assign arf_from_cpf_o[index] = 1'b0;
      assign cpf_write_select_o[index] = '0;
      assign cpf_merge_select_o[index] = '0;
      assign cpf_from_wrf_o[index] = 1'b0;
    end
  end

  // WRF NA bits and tags
  for (genvar index = FirstRegister; index < NumRegisters; index++) begin : gen_register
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
  end

  if (HasZero) begin : gen_zero
    assign wrf_na_q[0]  = 1'b0;
    assign wrf_tag_q[0] = '0;
  end

  // CPF NA bits and tags
  if (NumCheckpoints > 1) begin : gen_cpf
    for (genvar index = FirstRegister; index < NumRegisters; index++) begin : gen_register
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
      assign cpf_na_q[0]  = 1'b0;
      assign cpf_tag_q[0] = '0;
    end
  end else begin : gen_no_cpf
    for (genvar index = 0; index < NumRegisters; index++) begin : gen_register
      assign cpf_na_q[index]  = 1'b0;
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

  // Read NA bits
  for (genvar port = 0; port < NumReadPorts; port++) begin : gen_read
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
  `MLN_ASSERT(take_not_with_restore,
              (take_arf_i || take_cpf_i) |-> !(restore_arf_i || restore_cpf_i), clk_i, rst_ni)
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
