// PMP checker against a byte-by-byte model

module mln_pmp_tb;

  import mln_pkg::*;
  import mln_mmu_tb_pkg::*;

  localparam int unsigned NumRandomChecks = 200000;

  pmp_state_t       pmp;
  paddr_t           addr;
  logic       [4:0] size_bytes;
  access_e          access;
  priv_e            priv;
  logic             allow;

  mln_pmp dut (
      .pmp_i       (pmp),
      .addr_i      (addr),
      .size_bytes_i(size_bytes),
      .access_i    (access),
      .priv_i      (priv),
      .allow_o     (allow)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned allowed_count = 0;
  int unsigned partial_count = 0;
  int unsigned locked_m_count = 0;

  // Regions cluster around a few centers so that entries overlap and accesses
  // land on their edges

  function automatic logic [PaWidth-3:0] random_pmpaddr(longint unsigned center);
    logic [PaWidth-3:0] word;
    int ones;
    case ($urandom_range(
        0, 9
    ))
      0: word = '1;
      1: word = '0;
      2: word = (PaWidth - 2)'($urandom) | ((PaWidth - 2)'($urandom) << 32);
      default: begin
        word = (PaWidth - 2)'((center >> 2) + longint'($urandom_range(0, 64)) - 32);
        ones = $urandom_range(0, 8);
        if ($urandom_range(0, 1) == 1) begin
          for (int b = 0; b < ones; b++) word[b] = 1'b1;
          word[ones] = 1'b0;
        end
      end
    endcase
    return word;
  endfunction

  task automatic randomize_state(longint unsigned center);
    for (int entry = 0; entry < NumPmpEntries; entry++) begin
      pmp.cfg[entry].lock = ($urandom_range(0, 3) == 0);
      pmp.cfg[entry].reserved = '0;
      pmp.cfg[entry].mode = pmp_mode_e'($urandom_range(0, 3));
      if ($urandom_range(0, 2) == 0) pmp.cfg[entry].mode = PmpOff;
      pmp.cfg[entry].execute = 1'($urandom_range(0, 1));
      pmp.cfg[entry].write = 1'($urandom_range(0, 1));
      pmp.cfg[entry].read = 1'($urandom_range(0, 1));
      pmp.addr[entry] = random_pmpaddr(center);
    end
  endtask

  task automatic check_one(longint unsigned start, int size, access_e kind, priv_e level);
    bit expected;
    bit partial;
    addr = PaWidth'(start);
    size_bytes = 5'(size);
    access = kind;
    priv = level;
    #1;
    expected = pmp_model_allow(pmp, start, size, kind, level, partial);
    checks++;
    if (expected) allowed_count++;
    if (partial) partial_count++;
    if (allow !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("MISMATCH addr=%h size=%0d access=%s priv=%s dut=%b model=%b", start, size,
                 kind.name(), level.name(), allow, expected);
      end
    end
  endtask

  task automatic clear_state();
    for (int entry = 0; entry < NumPmpEntries; entry++) begin
      pmp.cfg[entry]  = '0;
      pmp.addr[entry] = '0;
    end
  endtask

  // Directed cases with known answers
  task automatic directed();
    clear_state();
    check_one(64'h8000_0000, 8, AccessRead, PrivM);
    check_one(64'h8000_0000, 8, AccessRead, PrivS);

    // NAPOT 4 KiB at 0x8000_0000, read-only
    pmp.cfg[3] = '{
        lock: 1'b0,
        reserved: 2'b0,
        mode: PmpNapot,
        execute: 1'b0,
        write: 1'b0,
        read: 1'b1
    };
    pmp.addr[3] = (PaWidth - 2)'((64'h8000_0000 >> 2) | 64'h1ff);
    check_one(64'h8000_0ff8, 8, AccessRead, PrivU);
    check_one(64'h8000_0ffc, 8, AccessRead, PrivU);
    check_one(64'h8000_0ff8, 8, AccessWrite, PrivS);
    check_one(64'h8000_0ff8, 8, AccessWrite, PrivM);

    // Locked NA4 in front of it
    pmp.cfg[1] = '{
        lock: 1'b1,
        reserved: 2'b0,
        mode: PmpNa4,
        execute: 1'b1,
        write: 1'b0,
        read: 1'b0
    };
    pmp.addr[1] = (PaWidth - 2)'(64'h8000_0010 >> 2);
    check_one(64'h8000_0010, 4, AccessRead, PrivM);
    check_one(64'h8000_0010, 4, AccessExecute, PrivM);
    check_one(64'h8000_0010, 8, AccessExecute, PrivM);
    check_one(64'h8000_0000, 16, AccessRead, PrivS);
    check_one(64'h8000_0010, 16, AccessRead, PrivS);

    // TOR from entry 3 up to 0x8000_2000, read and write
    pmp.cfg[4] = '{
        lock: 1'b0,
        reserved: 2'b0,
        mode: PmpTor,
        execute: 1'b0,
        write: 1'b1,
        read: 1'b1
    };
    pmp.addr[4] = (PaWidth - 2)'(64'h8000_2000 >> 2);
    check_one(64'h8000_1ff8, 8, AccessWrite, PrivU);
    check_one(64'h8000_2000, 8, AccessWrite, PrivU);
    check_one(64'h8000_2000, 8, AccessWrite, PrivM);

    // Whole address space
    pmp.cfg[15] = '{
        lock: 1'b0,
        reserved: 2'b0,
        mode: PmpNapot,
        execute: 1'b1,
        write: 1'b1,
        read: 1'b1
    };
    pmp.addr[15] = '1;
    check_one(64'hff_ffff_fff0, 16, AccessExecute, PrivU);
    check_one(64'h0, 1, AccessExecute, PrivU);
  endtask

  localparam longint unsigned Centers[4] = '{
      64'h8000_0000,
      64'h0000_0000,
      64'hff_ffff_f000,
      64'h00_4000_0000
  };

  initial begin
    automatic int sizes[5] = '{1, 2, 4, 8, 16};
    directed();

    for (int round = 0; round < NumRandomChecks / 50; round++) begin
      automatic longint unsigned center = Centers[$urandom_range(0, 3)];
      randomize_state(center);
      for (int access_index = 0; access_index < 50; access_index++) begin
        automatic int size = sizes[$urandom_range(0, 4)];
        automatic longint unsigned start;
        start = center + longint'($urandom_range(0, 511)) - 256;
        if ($urandom_range(0, 3) != 0) start = start & ~(longint'(size) - 1);
        start = start & ((64'd1 << PaWidth) - 1);
        if (start + longint'(size) > (64'd1 << PaWidth))
          start = (64'd1 << PaWidth) - longint'(size);
        check_one(start, size, access_e'($urandom_range(0, 2)), priv_e'($urandom_range(0, 2
                  ) == 2 ? 3 : $urandom_range(0, 1)));
        if (priv == PrivM && allow == 1'b0) locked_m_count++;
      end
    end

    $display("mln_pmp_tb: %0d checks, %0d allowed, %0d partial, %0d denied in M mode", checks,
             allowed_count, partial_count, locked_m_count);
    if (partial_count == 0 || locked_m_count == 0 || allowed_count == 0) begin
      $display("mln_pmp_tb: FAIL, stimulus missed a case");
      errors++;
    end
    if (errors != 0) begin
      $display("mln_pmp_tb: FAIL, %0d errors", errors);
      $fatal(1);
    end
    $display("mln_pmp_tb: PASS");
    $finish;
  end

endmodule
