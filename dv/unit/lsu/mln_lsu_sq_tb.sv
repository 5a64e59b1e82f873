// Store queue: directed search of a full queue

`include "mln_assert.svh"

// We fill the queue of each build with stores to distinct words and then
// search it with the age mark that a load takes at that point, the tail,
// which is then the head of the next lap. Every store is older than the
// load, so each search must find its own entry, the one at the head too.
module mln_lsu_sq_tb;

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumBuilds = 2;
  localparam longint unsigned StoreBase = 64'h8000_4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NumBuilds-1:0] write;
  sq_entry_t write_entry;
  word_addr_t search_word;
  byte_mask_t search_mask;
  sq_pointer_t search_limit[NumBuilds];
  logic [NumBuilds-1:0] full;
  sq_pointer_t tail[NumBuilds];
  sq_forward_t search[NumBuilds];

  always #5 clk = !clk;

  for (genvar build = 0; build < NumBuilds; build++) begin : gen_build
    localparam cfg_t Cfg = (build == 0) ? CfgLarge : CfgSmall;

    mln_lsu_sq #(
        .Cfg(Cfg)
    ) dut (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .write_i            (write[build]),
        .write_entry_i      (write_entry),
        .write_virtual_bit_i(1'b0),
        .full_o             (full[build]),
        .empty_o            (),
        .urgent_o           (),
        .tail_o             (tail[build]),
        .update_i           (1'b0),
        .update_index_i     ('0),
        .update_data_i      ('0),
        .update_addr_known_o(),
        .retire_i           ('0),
        .commit_i           (1'b0),
        .commit_epoch_i     ('0),
        .fail_i             (1'b0),
        .fail_epochs_i      ('0),
        .flush_i            (1'b0),
        .open_epochs_i      ('1),
        .search_word_i      (search_word),
        .search_mask_i      (search_mask),
        .search_limit_i     (search_limit[build]),
        .bypass_valid_i     (1'b0),
        .search_o           (search[build]),
        .entry_valid_o      (),
        .data_write_o       (),
        .data_write_index_o (),
        .data_update_index_o(),
        .data_head_index_o  (),
        .head_data_i        ('0),
        .head_valid_o       (),
        .head_o             (),
        .head_virtual_bit_o (),
        .pop_i              (1'b0),
        .head_index_o       (),
        .ahead_index_i      ('0),
        .ahead_valid_o      (),
        .ahead_o            (),
        .ahead_virtual_bit_o()
    );
  end

  int errors = 0;

  function automatic int unsigned entries(int unsigned build);
    return (build == 0) ? CfgLarge.sq_entries : CfgSmall.sq_entries;
  endfunction

  initial begin
    write = '0;
    write_entry = '0;
    search_word = '0;
    search_mask = '0;
    search_limit = '{default: '0};
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill both queues
    for (int unsigned count = 0; count < entries(0); count++) begin
      write_entry = '0;
      write_entry.state = SqSpeculative;
      write_entry.addr_known = 1'b1;
      write_entry.data_known = 1'b1;
      write_entry.paddr = paddr_t'(StoreBase + 8 * count);
      write_entry.byte_mask = 8'hff;
      for (int unsigned build = 0; build < NumBuilds; build++) begin
        write[build] = count < entries(build);
      end
      @(negedge clk);
    end
    write = '0;
    @(negedge clk);

    // Search each word with the tail as the age mark
    for (int unsigned build = 0; build < NumBuilds; build++) begin
      if (!full[build]) begin
        $display("ERROR build %0d: queue not full after %0d stores", build, entries(build));
        errors++;
      end
      search_limit[build] = tail[build];
    end
    search_mask = 8'h0f;
    for (int unsigned count = 0; count < entries(0); count++) begin
      search_word = word_addr_t'((StoreBase + 8 * count) >> WordOffsetWidth);
      #1;
      for (int unsigned build = 0; build < NumBuilds; build++) begin
        if (count < entries(
                build
            ) && (!search[build].overlap || !search[build].covered ||
                  32'(search[build].index) != count)) begin
          $display("ERROR build %0d: search of store %0d found overlap %0d covered %0d index %0d",
                   build, count, search[build].overlap, search[build].covered, search[build].index);
          errors++;
        end
      end
    end

    if (errors != 0) $fatal(1, "mln_lsu_sq_tb: %0d errors", errors);
    $display("mln_lsu_sq_tb: PASS");
    $finish;
  end

endmodule
