// NA bookkeeping harness: register state and two four-entry deferred queues

`include "mln_assert.svh"

module mln_formal_na (
    input logic clk_i,
    input logic rst_ni,

    // Free choices, made legal below
    input logic [1:0]      write_req_i,
    input logic [1:0][1:0] write_addr_i,
    input logic [1:0]      write_defer_i,
    input logic [1:0][1:0] write_data_i,
    input logic            take_req_i,
    input logic [1:0]      take_boundary_i,
    input logic            replay_req_i,
    input logic [1:0]      merge_data_i,
    input logic            commit_req_i,
    input logic            fail_req_i,
    input logic            fail_young_req_i,
    input logic [1:0][1:0] read_addr_i
);

  import mln_pkg::*;

  localparam cfg_t Cfg = '{
      has_simultaneous: 1'b1,
      num_checkpoints: 2,
      dq_entries: 4,
      sq_entries: 4,
      num_mshrs: 2,
      l1d_sets: 128,
      l1i_sets: 128
  };

  localparam int unsigned Entries = Cfg.dq_entries;
  localparam int unsigned PointerWidth = $clog2(Entries) + 1;
  localparam int unsigned Width = 2;
  localparam int unsigned Registers = 4;

  typedef logic [Width-1:0] value_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [PointerWidth-2:0] position_t;
  // Every append gets the next serial number, carried in the entry's seq field
  typedef logic [2:0] serial_t;

  // ---------------------------------------------------------------------------
  // Epochs, kept by the harness in place of speculation control
  // ---------------------------------------------------------------------------

  logic [1:0] open_q;
  logic       oldest_q;
  logic       speculating;
  logic       two_open;
  logic       current_epoch;

  assign speculating = |open_q;
  assign two_open = &open_q;
  assign current_epoch = two_open ? ~oldest_q : oldest_q;

  // Replay in flight, one stage from the DQ head to W
  logic    replay_valid_q;
  na_tag_t replay_tag_q;
  logic [1:0] replay_addr_q;
  serial_t replay_serial_q;
  serial_t next_serial_q;

  // ---------------------------------------------------------------------------
  // Deferred queues
  // ---------------------------------------------------------------------------

  logic      [1:0][1:0] append_valid;
  dq_entry_t [1:0][1:0] append_entry;
  logic      [1:0]      head_valid;
  dq_entry_t [1:0]      head_entry;
  logic      [1:0]      replay_take;
  logic      [1:0][1:0] retire_count;
  logic      [1:0]      rewind;
  logic      [1:0]      clear;
  pointer_t  [1:0]      tail;
  pointer_t  [1:0]      replay_pointer;
  pointer_t  [1:0]      head_pointer;
  logic      [1:0][1:0] room;
  logic      [1:0]      empty;
  logic      [1:0]      replay_empty;

  for (genvar dq = 0; dq < 2; dq++) begin : gen_dq
    mln_spec_dq #(
        .Entries(Entries)
    ) u_dq (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .append_valid_i(append_valid[dq]),
        .append_entry_i(append_entry[dq]),
        .head_valid_o  (head_valid[dq]),
        .head_entry_o  (head_entry[dq]),
        .replay_take_i (replay_take[dq]),
        .retire_count_i(retire_count[dq]),
        .rewind_i      (rewind[dq]),
        .clear_i       (clear[dq]),
        .tail_o        (tail[dq]),
        .second_tail_o (),
        .replay_o      (replay_pointer[dq]),
        .head_o        (head_pointer[dq]),
        .room_o         (room[dq]),
        .half_o         (),
        .three_quarter_o(),
        .empty_o       (empty[dq]),
        .replay_empty_o(replay_empty[dq])
    );
  end

  // ---------------------------------------------------------------------------
  // Legal traffic for one cycle
  // ---------------------------------------------------------------------------

  logic       fail;
  logic       fail_young;
  logic       commit;
  logic       take_arf;
  logic       take_cpf;
  logic [1:0] take_include;
  logic       new_epoch;
  logic [1:0] write_valid;
  logic [1:0] write_na;
  logic [1:0] port_new;
  logic [1:0] port_epoch;
  na_tag_t [1:0] write_tag;
  logic       replay;
  logic       merge;

  assign fail = fail_req_i && speculating;
  assign fail_young = fail && fail_young_req_i && two_open;

  // Ports at or after the boundary belong to the epoch a take opens
  assign take_arf = take_req_i && !speculating && !fail;
  assign take_cpf = take_req_i && speculating && !two_open && !fail;
  assign new_epoch = speculating ? ~oldest_q : oldest_q;
  for (genvar port = 0; port < 2; port++) begin : gen_port
    assign port_new[port] = (take_arf || take_cpf) && take_boundary_i <= 2'(port);
    assign take_include[port] = !port_new[port];
    assign port_epoch[port] = port_new[port] ? new_epoch : current_epoch;
  end

  // Deferrals go to an open epoch with room; x0 is never deferred
  logic [1:0] room_needed;
  always_comb begin
    write_valid = write_req_i & {2{!fail}};
    write_na = '0;
    room_needed = '0;
    for (int port = 0; port < 2; port++) begin
      if (write_valid[port] && write_defer_i[port] && write_addr_i[port] != '0 &&
          (speculating || port_new[port])) begin
        // Bit k of room: space for k + 1 appends
        if (room[port_epoch[port]][room_needed[port_epoch[port]]]) begin
          write_na[port] = 1'b1;
          room_needed[port_epoch[port]] = room_needed[port_epoch[port]] + 2'd1;
        end
      end
    end
  end

  // Tags name the DQ slot each deferral takes, the tail first
  logic [1:0][PointerWidth-2:0] next_slot;
  for (genvar dq = 0; dq < 2; dq++) begin : gen_next_slot
    assign next_slot[dq] = tail[dq][PointerWidth-2:0] + 1'b1;
  end

  always_comb begin
    append_valid = '0;
    append_entry = '0;
    for (int port = 0; port < 2; port++) begin
      write_tag[port].dq = port_epoch[port];
      write_tag[port].entry = dq_index_t'(tail[port_epoch[port]][PointerWidth-2:0]);
      if (port == 1 && write_na[0] && port_epoch[0] == port_epoch[1]) begin
        write_tag[port].entry = dq_index_t'(next_slot[port_epoch[port]]);
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (write_na[port]) begin
        automatic int slot = (port == 1 && write_na[0] && port_epoch[0] == port_epoch[1]) ? 1 : 0;
        append_valid[port_epoch[port]][slot] = 1'b1;
        append_entry[port_epoch[port]][slot].uop.valid = 1'b1;
        append_entry[port_epoch[port]][slot].uop.rd = reg_index_t'(write_addr_i[port]);
        append_entry[port_epoch[port]][slot].uop.rd_write = 1'b1;
        append_entry[port_epoch[port]][slot].seq = seq_t'(next_serial_q + serial_t'(port == 1 && write_na[0]));
      end
    end
  end

  // The replay at W merges this cycle; a new one leaves the oldest DQ head
  assign merge = replay_valid_q;
  assign replay = replay_req_i && speculating && head_valid[oldest_q] && !fail && !commit;
  always_comb begin
    replay_take = '0;
    retire_count = '0;
    replay_take[oldest_q] = replay;
    if (merge) retire_count[replay_tag_q.dq] = 2'd1;
  end

  // The oldest epoch commits once its DQ is empty and nothing of it is in flight
  logic append_to_oldest;
  assign append_to_oldest = (write_na[0] && port_epoch[0] == oldest_q) ||
      (write_na[1] && port_epoch[1] == oldest_q);
  assign commit = commit_req_i && speculating && empty[oldest_q] && !replay_valid_q && !fail &&
      !take_cpf && !append_to_oldest;

  // A fail clears the failed DQs; the flush also kills the older epoch's replays
  always_comb begin
    clear = '0;
    rewind = '0;
    if (fail_young) begin
      clear[~oldest_q] = 1'b1;
      rewind[oldest_q] = 1'b1;
    end else if (fail) begin
      clear = 2'b11;
    end
  end

  // ---------------------------------------------------------------------------
  // Register state under test
  // ---------------------------------------------------------------------------

  logic [1:0][Width-1:0] read_data;
  logic [1:0]            read_na;
  logic [31:0]           wrf_na;
  na_tag_t [31:0]        wrf_tag;
  logic [31:0]           cpf_na;
  na_tag_t [31:0]        cpf_tag;
  reg_index_t [1:0]      write_addr;
  reg_index_t [1:0]      merge_addr;
  reg_index_t [1:0]      read_addr;
  logic [1:0][Width-1:0] merge_data;

  for (genvar port = 0; port < 2; port++) begin : gen_index
    assign write_addr[port] = reg_index_t'(write_addr_i[port]);
    assign read_addr[port] = reg_index_t'(read_addr_i[port]);
  end
  assign merge_addr[0] = reg_index_t'(replay_addr_q);
  assign merge_addr[1] = '0;
  assign merge_data[0] = merge_data_i;
  assign merge_data[1] = '0;

  mln_regstate #(
      .NumCheckpoints(2),
      .HasZero       (1'b1),
      .NumReadPorts  (2),
      .NumWritePorts (2),
      .Width         (Width)
  ) u_regstate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_behind_i (1'b0),
      .read_addr_i   (read_addr),
      .read_data_o   (read_data),
      .read_na_o     (read_na),
      .write_valid_i (write_valid),
      .write_addr_i  (write_addr),
      .write_data_i  (write_data_i),
      .write_na_i    (write_na),
      .write_tag_i   (write_tag),
      .merge_valid_i ({1'b0, merge}),
      .merge_addr_i  (merge_addr),
      .merge_data_i  (merge_data),
      .merge_tag_i   ({replay_tag_q, replay_tag_q}),
      .take_arf_i    (take_arf),
      .take_cpf_i    (take_cpf),
      .take_include_i(take_include),
      .commit_i      (commit && two_open),
      .restore_arf_i (fail && !fail_young),
      .restore_cpf_i (fail_young),
      .wrf_na_o      (wrf_na),
      .wrf_tag_o     (wrf_tag),
      .cpf_na_o      (cpf_na),
      .cpf_tag_o     (cpf_tag)
  );

  // ---------------------------------------------------------------------------
  // Reference files, written from the copy rules of the design
  // ---------------------------------------------------------------------------

  value_t  [Registers-1:0] wrf_value_q;
  logic    [Registers-1:0] wrf_na_q;
  na_tag_t [Registers-1:0] wrf_tag_q;
  value_t  [Registers-1:0] cpf_value_q;
  logic    [Registers-1:0] cpf_na_q;
  na_tag_t [Registers-1:0] cpf_tag_q;
  value_t  [Registers-1:0] arf_value_q;

  // Data flops are not reset, so a value is only compared once it was written
  logic    [Registers-1:0] wrf_known_q;
  logic    [Registers-1:0] cpf_known_q;
  logic    [Registers-1:0] arf_known_q;
  logic    [Registers-1:0] wrf_known_next;
  logic    [Registers-1:0] taken_known;
  logic    [Registers-1:0] cpf_known_next;

  value_t  [Registers-1:0] wrf_value_next;
  logic    [Registers-1:0] wrf_na_next;
  na_tag_t [Registers-1:0] wrf_tag_next;
  value_t  [Registers-1:0] taken_value;
  logic    [Registers-1:0] taken_na;
  na_tag_t [Registers-1:0] taken_tag;
  value_t  [Registers-1:0] cpf_value_next;
  logic    [Registers-1:0] cpf_na_next;
  na_tag_t [Registers-1:0] cpf_tag_next;

  always_comb begin
    // Merges first, then ahead writes in program order
    for (int index = 0; index < Registers; index++) begin
      wrf_value_next[index] = wrf_value_q[index];
      wrf_na_next[index] = wrf_na_q[index];
      wrf_tag_next[index] = wrf_tag_q[index];
      cpf_value_next[index] = cpf_value_q[index];
      cpf_na_next[index] = cpf_na_q[index];
      cpf_tag_next[index] = cpf_tag_q[index];
      wrf_known_next[index] = wrf_known_q[index];
      cpf_known_next[index] = cpf_known_q[index];
      if (merge && replay_addr_q == 2'(index)) begin
        if (wrf_na_q[index] && wrf_tag_q[index] == replay_tag_q) begin
          wrf_value_next[index] = merge_data_i;
          wrf_na_next[index] = 1'b0;
          wrf_known_next[index] = 1'b1;
        end
        if (cpf_na_q[index] && cpf_tag_q[index] == replay_tag_q) begin
          cpf_value_next[index] = merge_data_i;
          cpf_na_next[index] = 1'b0;
          cpf_known_next[index] = 1'b1;
        end
      end
    end
    taken_value = wrf_value_next;
    taken_na = wrf_na_next;
    taken_tag = wrf_tag_next;
    taken_known = wrf_known_next;
    for (int port = 0; port < 2; port++) begin
      if (write_valid[port] && write_addr_i[port] != '0) begin
        wrf_value_next[write_addr_i[port]] = write_data_i[port];
        wrf_na_next[write_addr_i[port]] = write_na[port];
        wrf_tag_next[write_addr_i[port]] = write_tag[port];
        wrf_known_next[write_addr_i[port]] = 1'b1;
        if (take_include[port]) begin
          taken_known[write_addr_i[port]] = 1'b1;
          taken_value[write_addr_i[port]] = write_data_i[port];
          taken_na[write_addr_i[port]] = write_na[port];
          taken_tag[write_addr_i[port]] = write_tag[port];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      oldest_q <= 1'b0;
      replay_valid_q <= 1'b0;
      replay_tag_q <= '0;
      replay_addr_q <= '0;
      replay_serial_q <= '0;
      wrf_value_q <= '0;
      wrf_na_q <= '0;
      wrf_tag_q <= '0;
      cpf_value_q <= '0;
      cpf_na_q <= '0;
      cpf_tag_q <= '0;
      arf_value_q <= '0;
      wrf_known_q <= '0;
      cpf_known_q <= '0;
      arf_known_q <= '0;
    end else begin
      // Replay stage
      replay_valid_q <= replay;
      replay_tag_q <= '{dq: oldest_q, entry: dq_index_t'(replay_pointer[oldest_q][PointerWidth-2:0])};
      replay_addr_q <= 2'(head_entry[oldest_q].uop.rd);
      replay_serial_q <= serial_t'(head_entry[oldest_q].seq);

      // Epochs
      if (fail_young) begin
        open_q <= open_q;
      end else if (fail) begin
        open_q <= '0;
      end else if (commit) begin
        open_q[oldest_q] <= 1'b0;
        if (two_open) oldest_q <= ~oldest_q;
      end
      if (take_arf) begin
        open_q[oldest_q] <= 1'b1;
      end else if (take_cpf) begin
        open_q[~oldest_q] <= 1'b1;
      end

      // Files
      wrf_value_q <= wrf_value_next;
      wrf_na_q <= wrf_na_next;
      wrf_tag_q <= wrf_tag_next;
      cpf_value_q <= cpf_value_next;
      cpf_na_q <= cpf_na_next;
      cpf_tag_q <= cpf_tag_next;
      wrf_known_q <= wrf_known_next;
      cpf_known_q <= cpf_known_next;
      if (take_arf) begin
        arf_value_q <= taken_value;
        arf_known_q <= taken_known;
      end
      if (take_cpf) begin
        cpf_known_q <= taken_known;
        cpf_value_q <= taken_value;
        cpf_na_q <= taken_na;
        cpf_tag_q <= taken_tag;
      end
      if (commit && two_open) begin
        arf_value_q <= cpf_value_q;
        arf_known_q <= cpf_known_q;
      end
      if (fail_young) begin
        wrf_value_q <= cpf_value_next;
        wrf_na_q <= cpf_na_next;
        wrf_tag_q <= cpf_tag_next;
        wrf_known_q <= cpf_known_next;
      end else if (fail) begin
        wrf_value_q <= arf_value_q;
        wrf_known_q <= arf_known_q;
        wrf_na_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deferred-queue reference: serial numbers in append order
  // ---------------------------------------------------------------------------

  // Per queue, first_q is the oldest entry not yet retired at W, count_q the
  // entries appended and not retired or cleared, and taken_q how many of them,
  // from the oldest, have left for W since the last rewind
  localparam int unsigned OfferBound = 2;

  typedef logic [PointerWidth-1:0] count_t;

  serial_t   [1:0][Entries-1:0] serial_q;
  logic      [1:0][Entries-1:0][1:0] rd_q;
  position_t [1:0]              first_q;
  count_t    [1:0]              count_q;
  count_t    [1:0]              taken_q;
  logic      [1:0][1:0]         offer_wait_q;

  logic [1:0] dq_retire;
  logic [1:0] offer_due;

  always_comb begin
    for (int dq = 0; dq < 2; dq++) begin
      dq_retire[dq] = merge && replay_tag_q.dq == 1'(dq);
      // A rewind or clear holds the RAM read, so its cycle does not count
      offer_due[dq] = taken_q[dq] < count_q[dq] && !head_valid[dq] && !rewind[dq] && !clear[dq];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q <= '0;
      rd_q <= '0;
      first_q <= '0;
      count_q <= '0;
      taken_q <= '0;
      next_serial_q <= '0;
      offer_wait_q <= '0;
    end else begin
      next_serial_q <= next_serial_q + serial_t'(write_na[0]) + serial_t'(write_na[1]);
      for (int dq = 0; dq < 2; dq++) begin
        automatic position_t first = first_q[dq];
        automatic count_t count = count_q[dq];
        automatic count_t taken = taken_q[dq];

        // Retire at W, then the take of this cycle, then a rewind
        if (dq_retire[dq]) begin
          first = first + position_t'(1);
          count = count - count_t'(1);
          taken = taken - count_t'(1);
        end
        if (replay_take[dq]) begin
          taken = taken + count_t'(1);
        end
        if (rewind[dq]) begin
          taken = '0;
        end

        // Appends, oldest first
        for (int slot = 0; slot < 2; slot++) begin
          if (append_valid[dq][slot]) begin
            serial_q[dq][position_t'(first + position_t'(count))] <=
                serial_t'(append_entry[dq][slot].seq);
            rd_q[dq][position_t'(first + position_t'(count))] <= 2'(append_entry[dq][slot].uop.rd);
            count = count + count_t'(1);
          end
        end

        if (clear[dq]) begin
          first = '0;
          count = '0;
          taken = '0;
        end
        first_q[dq] <= first;
        count_q[dq] <= count;
        taken_q[dq] <= taken;

        // Cycles in a row with an entry due for replay and none offered
        offer_wait_q[dq] <= offer_due[dq] ? offer_wait_q[dq] + 2'd1 : 2'd0;
      end
    end
  end

  // One epoch from its checkpoint through a merge at W to its end
  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseTaken,
    PhaseReplayed
  } phase_e;

  phase_e phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
    end else if (commit || fail) begin
      phase_q <= PhaseIdle;
    end else if (take_arf && |write_na) begin
      phase_q <= PhaseTaken;
    end else if (phase_q == PhaseTaken && merge) begin
      phase_q <= PhaseReplayed;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A tag's producer waits unreplayed while its slot lies between the DQ head
  // (oldest replay not yet at W) and the tail
  function automatic logic waiting(na_tag_t tag);
    pointer_t count;
    logic [PointerWidth-2:0] distance;
    count = tail[tag.dq] - head_pointer[tag.dq];
    distance = tag.entry[PointerWidth-2:0] - head_pointer[tag.dq][PointerWidth-2:0];
    return open_q[tag.dq] && tag.entry < dq_index_t'(Entries) && pointer_t'(distance) < count;
  endfunction

  logic [Registers-1:0] wrf_na_exact;
  logic [Registers-1:0] wrf_tag_exact;
  logic [Registers-1:0] wrf_producer_waits;
  logic [Registers-1:0] cpf_na_exact;
  logic [Registers-1:0] cpf_tag_exact;
  logic [1:0]           read_value_exact;
  logic                 sync_clean;
  logic                 zero_never_na;

  always_comb begin
    for (int index = 0; index < Registers; index++) begin
      wrf_na_exact[index] = wrf_na[index] == wrf_na_q[index];
      wrf_tag_exact[index] = !wrf_na[index] || wrf_tag[index] == wrf_tag_q[index];
      wrf_producer_waits[index] = wrf_na[index] == (wrf_na_q[index] && waiting(wrf_tag_q[index]));
      cpf_na_exact[index] = !two_open || cpf_na[index] == cpf_na_q[index];
      cpf_tag_exact[index] = !two_open || !cpf_na[index] || cpf_tag[index] == cpf_tag_q[index];
    end
    for (int port = 0; port < 2; port++) begin
      read_value_exact[port] = read_na[port] == wrf_na_q[read_addr_i[port]] &&
          (read_na[port] || !wrf_known_q[read_addr_i[port]] ||
           read_data[port] == wrf_value_q[read_addr_i[port]]);
    end
  end

  assign sync_clean = speculating || wrf_na[Registers-1:0] == '0;
  assign zero_never_na = !wrf_na[0] && !cpf_na[0];

  // Every appended entry is offered in order, retires once as the oldest
  // taken entry, or is cleared by a fail
  logic [1:0] dq_count_exact;
  logic [1:0] dq_offer_in_order;
  logic [1:0] dq_offer_in_time;
  logic       dq_retire_oldest;

  always_comb begin
    for (int dq = 0; dq < 2; dq++) begin
      dq_count_exact[dq] = pointer_t'(tail[dq] - head_pointer[dq]) == count_q[dq] &&
          empty[dq] == (count_q[dq] == '0);
      dq_offer_in_order[dq] = !head_valid[dq] || (taken_q[dq] < count_q[dq] &&
          serial_t'(head_entry[dq].seq) ==
          serial_q[dq][position_t'(first_q[dq] + position_t'(taken_q[dq]))]);
      dq_offer_in_time[dq] = offer_wait_q[dq] <= 2'(OfferBound);
    end
  end

  assign dq_retire_oldest = !merge || (count_q[replay_tag_q.dq] != '0 &&
      taken_q[replay_tag_q.dq] != '0 &&
      replay_serial_q == serial_q[replay_tag_q.dq][first_q[replay_tag_q.dq]]);

  // ---------------------------------------------------------------------------
  // Invariants that tie the RTL state to the reference
  // ---------------------------------------------------------------------------

  // They reach into the DQs and the register slices, so that the properties
  // close by induction rather than only up to a depth
  localparam int unsigned Checks = 9;

  logic [1:0][Checks-1:0] dq_invariant;

  for (genvar dq = 0; dq < 2; dq++) begin : gen_dq_invariant
    pointer_t              read_position;
    pointer_t              used;
    logic                  head_register_valid;
    logic                  skid_valid;
    logic                  landing_valid;
    pointer_t              skid_position;
    pointer_t              landing_position;
    dq_entry_t             head_register_entry;
    dq_entry_t             skid_entry;
    dq_entry_t             landing_entry;
    dq_entry_t [Entries-1:0] stored;
    logic      [Entries-1:0] stored_exact;

    assign read_position = gen_dq[dq].u_dq.read_q;
    assign head_register_valid = gen_dq[dq].u_dq.head_valid_q;
    assign skid_valid = gen_dq[dq].u_dq.skid_valid_q;
    assign landing_valid = gen_dq[dq].u_dq.landing_q;
    assign head_register_entry = gen_dq[dq].u_dq.head_entry_q;
    assign skid_entry = gen_dq[dq].u_dq.skid_entry_q;
    assign landing_entry = gen_dq[dq].u_dq.landing_entry;
    assign used = tail[dq] - head_pointer[dq];

    // Buffer places in age order from the replay pointer
    assign skid_position = replay_pointer[dq] + 1'b1;
    assign landing_position = read_position - 1'b1;

    // Entry p sits in bank p[0], row p[1]
    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      for (genvar row = 0; row < Entries / 2; row++) begin : gen_row
        assign stored[row*2+bank] =
            dq_entry_t'(gen_dq[dq].u_dq.gen_bank[bank].u_ram.gen_model.memory_q[row]);
      end
    end

    always_comb begin
      for (int slot = 0; slot < Entries; slot++) begin
        stored_exact[slot] = position_t'(position_t'(slot) - first_q[dq]) >= count_q[dq] ||
            (serial_t'(stored[slot].seq) == serial_q[dq][slot] &&
             2'(stored[slot].uop.rd) == rd_q[dq][slot]);
      end
    end

    assign dq_invariant[dq][0] = used <= pointer_t'(Entries) &&
        pointer_t'(replay_pointer[dq] - head_pointer[dq]) <= used &&
        pointer_t'(read_position - replay_pointer[dq]) <=
        pointer_t'(tail[dq] - replay_pointer[dq]) &&
        32'(pointer_t'(read_position - replay_pointer[dq])) ==
        32'(head_register_valid) + 32'(skid_valid) + 32'(landing_valid) &&
        (!skid_valid || head_register_valid);
    assign dq_invariant[dq][1] = 32'(gen_dq[dq].u_dq.free_q) == Entries - 32'(used) &&
        room[dq] == {32'(used) + 2 <= Entries, 32'(used) + 1 <= Entries} &&
        empty[dq] == (tail[dq] == head_pointer[dq]) &&
        replay_empty[dq] == (tail[dq] == replay_pointer[dq]);
    assign dq_invariant[dq][2] = first_q[dq] == position_t'(head_pointer[dq]) &&
        taken_q[dq] == pointer_t'(replay_pointer[dq] - head_pointer[dq]);
    assign dq_invariant[dq][3] = !landing_valid || (
        gen_dq[dq].u_dq.landing_bank_q == landing_position[0] &&
        serial_t'(landing_entry.seq) == serial_q[dq][position_t'(landing_position)] &&
        2'(landing_entry.uop.rd) == rd_q[dq][position_t'(landing_position)]);
    assign dq_invariant[dq][4] = !skid_valid || (
        serial_t'(skid_entry.seq) == serial_q[dq][position_t'(skid_position)] &&
        2'(skid_entry.uop.rd) == rd_q[dq][position_t'(skid_position)]);
    assign dq_invariant[dq][5] = &stored_exact;

    // An entry due for replay lands in the RAM output after one cycle of
    // waiting and reaches the head register after the second
    assign dq_invariant[dq][6] = (open_q[dq] || count_q[dq] == '0) &&
        (offer_wait_q[dq] == '0 || head_register_valid || landing_valid) &&
        (offer_wait_q[dq] < 2'd2 || head_register_valid);
    // The one replay in flight is the head of the oldest DQ
    assign dq_invariant[dq][7] =
        taken_q[dq] == pointer_t'(replay_valid_q && replay_tag_q.dq == 1'(dq));
    assign dq_invariant[dq][8] = !head_register_valid || (
        serial_t'(head_register_entry.seq) == serial_q[dq][position_t'(replay_pointer[dq])] &&
        2'(head_register_entry.uop.rd) == rd_q[dq][position_t'(replay_pointer[dq])]);
  end

  logic                 replay_invariant;
  logic [Registers-1:0] wrf_producer_known;
  logic [Registers-1:0] cpf_producer_known;
  logic [Registers-1:0] wrf_value_exact;
  logic [Registers-1:0] arf_value_exact;
  logic [Registers-1:0] cpf_value_exact;

  logic epoch_invariant;
  logic zero_clean;

  assign epoch_invariant = !speculating || open_q[oldest_q];
  assign zero_clean = !wrf_known_q[0] && !wrf_na_q[0] && !cpf_known_q[0] && !cpf_na_q[0] &&
      !arf_known_q[0];

  assign replay_invariant = !replay_valid_q || (replay_tag_q.dq == oldest_q && open_q[oldest_q] &&
      replay_tag_q.entry == dq_index_t'(first_q[oldest_q]) &&
      replay_serial_q == serial_q[oldest_q][first_q[oldest_q]] &&
      replay_addr_q == rd_q[oldest_q][first_q[oldest_q]]);

  always_comb begin
    for (int index = 0; index < Registers; index++) begin
      wrf_producer_known[index] = !wrf_na_q[index] || (waiting(wrf_tag_q[index]) &&
          rd_q[wrf_tag_q[index].dq][position_t'(wrf_tag_q[index].entry)] == 2'(index));
      cpf_producer_known[index] = !two_open || !cpf_na_q[index] ||
          (cpf_tag_q[index].dq == oldest_q && waiting(cpf_tag_q[index]) &&
          rd_q[cpf_tag_q[index].dq][position_t'(cpf_tag_q[index].entry)] == 2'(index));
      wrf_value_exact[index] = index == 0 || !wrf_known_q[index] ||
          u_regstate.gen_slice[0].u_slice.wrf_q[index] == wrf_value_q[index];
      arf_value_exact[index] = index == 0 || !arf_known_q[index] ||
          u_regstate.gen_slice[0].u_slice.arf_q[index] == arf_value_q[index];
      cpf_value_exact[index] = index == 0 || !two_open || !cpf_known_q[index] ||
          u_regstate.gen_slice[0].u_slice.cpf_q[index] == cpf_value_q[index];
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && started_q) begin
      p_na_while_producer_waits: assert (&wrf_producer_waits);
      p_wrf_na: assert (&wrf_na_exact);
      p_wrf_tag: assert (&wrf_tag_exact);
      p_cpf_na: assert (&cpf_na_exact);
      p_cpf_tag: assert (&cpf_tag_exact);
      p_read_value: assert (&read_value_exact);
      p_sync_clean: assert (sync_clean);
      p_zero: assert (zero_never_na);
      p_dq_count: assert (&dq_count_exact);
      p_dq_offer_in_order: assert (&dq_offer_in_order);
      p_dq_retire_oldest: assert (dq_retire_oldest);
      p_dq_offer_in_time: assert (&dq_offer_in_time);

      i_dq: assert (&dq_invariant);
      i_replay: assert (epoch_invariant && replay_invariant);
      i_producer: assert ((&wrf_producer_known) && (&cpf_producer_known));
      i_value: assert ((&wrf_value_exact) && (&arf_value_exact) && (&cpf_value_exact) && zero_clean);
    end
  end

  // Reachability of the design-review cases
  always_comb begin
    if (rst_ni && started_q) begin
      c_take_with_older_write: cover (take_arf && write_valid[0] && take_include[0] && write_na[1]);
      c_cpf_take_with_merge: cover (take_cpf && merge && wrf_na_q[replay_addr_q]);
      c_young_fail_with_merge: cover (fail_young && merge && cpf_na_q[replay_addr_q] &&
                                      cpf_tag_q[replay_addr_q] == replay_tag_q);
      c_sync: cover (commit && !two_open && replay_pointer[oldest_q] != '0);
      c_speculate_replay_commit: cover (phase_q == PhaseReplayed && commit);
      c_speculate_replay_fail: cover (phase_q == PhaseReplayed && fail);
    end
  end
`else
  `MLN_ASSERT(a_na_while_producer_waits, &wrf_producer_waits, clk_i, rst_ni)
  `MLN_ASSERT(a_wrf_na, &wrf_na_exact, clk_i, rst_ni)
  `MLN_ASSERT(a_wrf_tag, &wrf_tag_exact, clk_i, rst_ni)
  `MLN_ASSERT(a_cpf_na, two_open |-> cpf_na[Registers-1:0] == cpf_na_q, clk_i, rst_ni)
  `MLN_ASSERT(a_cpf_tag, &cpf_tag_exact, clk_i, rst_ni)
  `MLN_ASSERT(a_read_value, &read_value_exact, clk_i, rst_ni)
  `MLN_ASSERT(a_sync_clean, commit && !two_open |=> wrf_na[Registers-1:0] == '0 || speculating, clk_i,
              rst_ni)
  `MLN_ASSERT(a_sync_idle, !speculating |-> wrf_na[Registers-1:0] == '0, clk_i, rst_ni)
  `MLN_ASSERT(a_zero, !wrf_na[0] && !cpf_na[0], clk_i, rst_ni)

  // Nothing lost or duplicated in the DQs, and the next entry offered in time
  for (genvar dq = 0; dq < 2; dq++) begin : gen_dq_check
    `MLN_ASSERT(a_dq_count, pointer_t'(tail[dq] - head_pointer[dq]) == count_q[dq], clk_i, rst_ni)
    `MLN_ASSERT(a_dq_offer_in_order, head_valid[dq] |-> dq_offer_in_order[dq], clk_i, rst_ni)
    `MLN_ASSERT(a_dq_offer_in_time, offer_due[dq] [*OfferBound] |=> !offer_due[dq], clk_i,
                rst_ni)
  end
  `MLN_ASSERT(a_dq_retire_oldest, merge |-> dq_retire_oldest, clk_i, rst_ni)

  // Invariants of the proof
  `MLN_ASSERT(i_dq, &dq_invariant, clk_i, rst_ni)
  `MLN_ASSERT(i_replay, epoch_invariant && replay_invariant, clk_i, rst_ni)
  `MLN_ASSERT(i_producer, (&wrf_producer_known) && (&cpf_producer_known), clk_i, rst_ni)
  `MLN_ASSERT(i_value, (&wrf_value_exact) && (&arf_value_exact) && (&cpf_value_exact) && zero_clean,
              clk_i, rst_ni)

  // Copies keep the writes and merges of their own cycle
  logic merge_cpf_na;
  assign merge_cpf_na = cpf_na_next[replay_addr_q];
  `MLN_ASSERT(a_restore_cpf_merge, fail_young && merge |=> read_addr_i[0] != $past(replay_addr_q) ||
              read_na[0] == $past(merge_cpf_na), clk_i, rst_ni)

  `MLN_COVER(c_take_with_older_write, take_arf && write_valid[0] && take_include[0] && write_na[1], clk_i,
             rst_ni)
  `MLN_COVER(c_young_fail_with_merge, fail_young && merge && cpf_na_q[replay_addr_q], clk_i, rst_ni)
  `MLN_COVER(c_speculate_replay_commit, phase_q == PhaseReplayed && commit, clk_i, rst_ni)
  `MLN_COVER(c_speculate_replay_fail, phase_q == PhaseReplayed && fail, clk_i, rst_ni)
`endif

endmodule
