// Constrained-random RV64IMAC and RV64GC test program generator
package mln_gen_pkg;

  // Categories, profiles and modes
  typedef enum int unsigned {
    CatAlu,
    CatChain,
    CatPair,
    CatMiss,
    CatLocal,
    CatBranch,
    CatCall,
    CatAmo,
    CatCsr,
    CatTrap,
    CatVm,
    CatPhase,
    CatIrq,
    CatMissChain,
    CatMissBranch,
    CatStoreAlias,
    CatMissSerial,
    CatFpArith,
    CatFpChain,
    CatFpMiss,
    CatFpLocal,
    CatFpCsr,
    CatFpDivide
  } category_e;

  localparam int unsigned NumCategories = 23;
  localparam int unsigned NumBaseCategories = 13;
  localparam int unsigned NumDeferredCategories = 4;
  localparam int unsigned NumFpCategories = 6;

  typedef enum int unsigned {
    ProfileAlu,
    ProfileMem,
    ProfileBranch,
    ProfileAmo,
    ProfileVm,
    ProfilePriv,
    ProfileMix,
    ProfileDefer,
    ProfileSerial,
    ProfileFp
  } profile_e;

  typedef enum int unsigned {
    ModeU = 0,
    ModeS = 1,
    ModeM = 3
  } mode_e;

  typedef enum int unsigned {
    FormatR,
    FormatI,
    FormatLoad,
    FormatStore,
    FormatBranch,
    FormatAmo,
    FormatLr,
    FormatCsr,
    FormatCsrImm,
    FormatBare,
    FormatLi,
    FormatLa,
    FormatText,
    FormatLabel,
    FormatComment
  } format_e;

  // Register conventions
  localparam int unsigned RegZero = 0;
  localparam int unsigned RegRa = 1;
  localparam int unsigned RegSp = 2;
  localparam int unsigned RegLocalBase = 8;
  localparam int unsigned RegMissPointer = 9;
  localparam int unsigned RegLoop = 24;
  localparam int unsigned RegShuffle = 25;
  localparam int unsigned RegAmoBase = 26;
  localparam int unsigned RegWindowBase = 27;
  localparam int unsigned RegScratch0 = 29;
  localparam int unsigned RegScratch1 = 30;
  localparam int unsigned RegScratch2 = 31;

  localparam int unsigned NumPoolRegs = 18;
  localparam int unsigned PoolRegs[NumPoolRegs] = '{
    5, 6, 7, 28, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  };

  // Memory layout
  localparam int unsigned LocalBytes = 2048;
  localparam int unsigned AmoBytes = 256;
  localparam int unsigned WindowPages = 8;
  localparam longint unsigned WindowVa = 64'h4000_0000;
  localparam longint unsigned FaultPa = 64'h8800_0000;
  // Stores to missing cacheable memory are dropped with an error interrupt in
  // the core but trap in QEMU, so store faults aim at this hole in the I/O range
  localparam longint unsigned HolePa = 64'h0;
  localparam longint unsigned AliasOffset = 64'h4000_0000;
  localparam longint unsigned GigaPte = 64'h2000_0000;

  // PTE bits
  localparam int unsigned PteV = 'h01;
  localparam int unsigned PteR = 'h02;
  localparam int unsigned PteW = 'h04;
  localparam int unsigned PteX = 'h08;
  localparam int unsigned PteU = 'h10;
  localparam int unsigned PteA = 'h40;
  localparam int unsigned PteD = 'h80;

  // Exception causes
  localparam int unsigned CauseFetchAccess = 1;
  localparam int unsigned CauseIllegal = 2;
  localparam int unsigned CauseBreakpoint = 3;
  localparam int unsigned CauseLoadMisaligned = 4;
  localparam int unsigned CauseLoadAccess = 5;
  localparam int unsigned CauseStoreMisaligned = 6;
  localparam int unsigned CauseStoreAccess = 7;
  localparam int unsigned CauseEcallU = 8;
  localparam int unsigned CauseFetchPage = 12;
  localparam int unsigned CauseLoadPage = 13;
  localparam int unsigned CauseStorePage = 15;

  // Exceptions that go to S when delegation is on. Ecalls stay in M because
  // the mode switch leaves S and U through them.
  localparam longint unsigned DelegatedCauses =
      (64'd1 << CauseIllegal) | (64'd1 << CauseBreakpoint) |
      (64'd1 << CauseLoadPage) | (64'd1 << CauseStorePage);

  // Dynamic instructions of each trap handler on the skip path
  localparam int unsigned MachineHandlerCost = 34;
  localparam int unsigned SupervisorHandlerCost = 13;

  function automatic string reg_name(int unsigned index);
    case (index)
      0: return "zero";
      1: return "ra";
      2: return "sp";
      3: return "gp";
      4: return "tp";
      5: return "t0";
      6: return "t1";
      7: return "t2";
      8: return "s0";
      9: return "s1";
      10: return "a0";
      11: return "a1";
      12: return "a2";
      13: return "a3";
      14: return "a4";
      15: return "a5";
      16: return "a6";
      17: return "a7";
      18: return "s2";
      19: return "s3";
      20: return "s4";
      21: return "s5";
      22: return "s6";
      23: return "s7";
      24: return "s8";
      25: return "s9";
      26: return "s10";
      27: return "s11";
      28: return "t3";
      29: return "t4";
      30: return "t5";
      default: return "t6";
    endcase
  endfunction

  function automatic string profile_name(profile_e profile);
    case (profile)
      ProfileAlu: return "alu";
      ProfileMem: return "mem";
      ProfileBranch: return "branch";
      ProfileAmo: return "amo";
      ProfileVm: return "vm";
      ProfilePriv: return "priv";
      ProfileDefer: return "defer";
      ProfileSerial: return "serial";
      ProfileFp: return "fp";
      default: return "mix";
    endcase
  endfunction

  function automatic bit parse_profile(string name, output profile_e profile);
    profile = ProfileMix;
    for (int index = 0; index <= int'(ProfileFp); index++) begin
      if (profile_name(profile_e'(index)) == name) begin
        profile = profile_e'(index);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string mode_name(mode_e mode);
    case (mode)
      ModeU: return "U";
      ModeS: return "S";
      default: return "M";
    endcase
  endfunction

  // Seeded xorshift64* source. We draw everything below the knobs from it,
  // because randomize() is far too slow to call per instruction.
  class mln_gen_random;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
      void'(next());
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit <= 1) return 0;
      return int'((next() >> 16) % longint'(limit));
    endfunction

    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    // 64-bit values with the edges over-represented
    function longint unsigned value();
      case (below(10))
        0: return 64'h0;
        1: return '1;
        2: return 64'h8000_0000_0000_0000;
        3: return 64'h7fff_ffff_ffff_ffff;
        4: return 64'h0000_0000_8000_0000;
        5: return 64'hffff_ffff_7fff_ffff;
        6: return longint'(range(-64, 64));
        default: return next();
      endcase
    endfunction

    function int immediate();
      case (below(8))
        0: return 0;
        1: return -1;
        2: return 2047;
        3: return -2048;
        default: return range(-2048, 2047);
      endcase
    endfunction
  endclass

  // One line of assembly, normally one instruction
  class mln_gen_item;
    format_e format;
    string mnemonic;
    int unsigned rd;
    int unsigned rs1;
    int unsigned rs2;
    longint imm;
    string text;

    function new(format_e format, string mnemonic);
      this.format = format;
      this.mnemonic = mnemonic;
    endfunction

    static function string pad(string mnemonic, string operands);
      string line = {"    ", mnemonic};
      if (operands.len() == 0) return line;
      line = {line, " "};
      while (line.len() < 12) line = {line, " "};
      return {line, operands};
    endfunction

    function string render();
      case (format)
        FormatR:
          return pad(mnemonic, $sformatf("%s, %s, %s", reg_name(rd), reg_name(rs1), reg_name(rs2)));
        FormatI:
          return pad(mnemonic, $sformatf("%s, %s, %0d", reg_name(rd), reg_name(rs1), imm));
        FormatLoad:
          return pad(mnemonic, $sformatf("%s, %0d(%s)", reg_name(rd), imm, reg_name(rs1)));
        FormatStore:
          return pad(mnemonic, $sformatf("%s, %0d(%s)", reg_name(rs2), imm, reg_name(rs1)));
        FormatBranch:
          return pad(mnemonic, $sformatf("%s, %s, %s", reg_name(rs1), reg_name(rs2), text));
        FormatAmo:
          return pad(mnemonic, $sformatf("%s, %s, (%s)", reg_name(rd), reg_name(rs2), reg_name(rs1)));
        FormatLr:
          return pad(mnemonic, $sformatf("%s, (%s)", reg_name(rd), reg_name(rs1)));
        FormatCsr:
          return pad(mnemonic, $sformatf("%s, %s, %s", reg_name(rd), text, reg_name(rs1)));
        FormatCsrImm:
          return pad(mnemonic, $sformatf("%s, %s, %0d", reg_name(rd), text, imm));
        FormatBare:
          return pad(mnemonic, "");
        FormatLi:
          return pad("li", $sformatf("%s, 0x%0h", reg_name(rd), imm));
        FormatLa:
          return pad("la", $sformatf("%s, %s", reg_name(rd), text));
        FormatText:
          return pad(mnemonic, text);
        FormatLabel:
          return {text, ":"};
        default:
          return {"    // ", text};
      endcase
    endfunction
  endclass

  // Knobs of one program, randomized once
  class mln_gen_knobs;
    profile_e profile;

    rand int unsigned weight[NumBaseCategories];
    rand int unsigned target_instructions;
    rand int unsigned miss_footprint_kib;
    rand int unsigned miss_stride;
    rand int unsigned miss_loads_per_iteration;
    rand int unsigned mispredict_percent;
    rand int unsigned alias_percent;
    rand int unsigned pte_edit_percent;
    rand int unsigned function_count;
    rand bit use_vm;
    rand bit use_delegation;
    rand bit allow_s;
    rand bit allow_u;
    rand int unsigned asid;

    constraint sizes_c {
      target_instructions inside {[900 : 2200]};
      miss_footprint_kib inside {64, 128, 256, 512};
      miss_stride inside {64, 128, 192, 576, 4096, 8192};
      miss_loads_per_iteration inside {[1 : 4]};
      mispredict_percent inside {[20 : 90]};
      alias_percent inside {[10 : 70]};
      pte_edit_percent inside {[10 : 40]};
      function_count inside {[3 : 8]};
      asid inside {[0 : 255]};
      foreach (weight[index]) weight[index] <= 60;
    }

    constraint profile_c {
      if (profile == ProfileAlu) {
        weight[CatAlu] inside {[30 : 60]};
        weight[CatChain] inside {[10 : 30]};
        weight[CatPair] inside {[10 : 30]};
        weight[CatBranch] inside {[0 : 5]};
        weight[CatCall] inside {[0 : 5]};
        weight[CatMiss] == 0;
        weight[CatLocal] == 0;
        weight[CatAmo] == 0;
        weight[CatCsr] == 0;
        weight[CatTrap] == 0;
        weight[CatVm] == 0;
        weight[CatPhase] == 0;
        weight[CatIrq] == 0;
      }
      if (profile == ProfileMem) {
        weight[CatMiss] inside {[20 : 50]};
        weight[CatLocal] inside {[20 : 40]};
        weight[CatChain] inside {[5 : 15]};
        weight[CatAlu] inside {[0 : 10]};
        weight[CatPair] inside {[0 : 5]};
        weight[CatBranch] inside {[0 : 5]};
        weight[CatAmo] inside {[0 : 5]};
        weight[CatCall] == 0;
        weight[CatCsr] == 0;
        weight[CatTrap] == 0;
        weight[CatVm] == 0;
        weight[CatPhase] == 0;
        weight[CatIrq] == 0;
      }
      if (profile == ProfileBranch) {
        weight[CatBranch] inside {[30 : 60]};
        weight[CatCall] inside {[15 : 30]};
        weight[CatAlu] inside {[5 : 15]};
        weight[CatChain] inside {[0 : 10]};
        weight[CatPair] == 0;
        weight[CatMiss] inside {[0 : 5]};
        weight[CatLocal] == 0;
        weight[CatAmo] == 0;
        weight[CatCsr] == 0;
        weight[CatTrap] == 0;
        weight[CatVm] == 0;
        weight[CatPhase] == 0;
        weight[CatIrq] == 0;
      }
      if (profile == ProfileAmo) {
        weight[CatAmo] inside {[30 : 60]};
        weight[CatLocal] inside {[10 : 20]};
        weight[CatAlu] inside {[5 : 15]};
        weight[CatTrap] inside {[5 : 10]};
        weight[CatMiss] inside {[0 : 5]};
        weight[CatChain] == 0;
        weight[CatPair] == 0;
        weight[CatBranch] == 0;
        weight[CatCall] == 0;
        weight[CatCsr] == 0;
        weight[CatVm] == 0;
        weight[CatPhase] == 0;
        weight[CatIrq] == 0;
      }
      if (profile == ProfileVm) {
        weight[CatVm] inside {[30 : 50]};
        weight[CatPhase] inside {[3 : 8]};
        weight[CatLocal] inside {[5 : 10]};
        weight[CatMiss] inside {[5 : 10]};
        weight[CatAlu] inside {[5 : 10]};
        weight[CatTrap] inside {[5 : 10]};
        weight[CatAmo] inside {[0 : 10]};
        weight[CatChain] == 0;
        weight[CatPair] == 0;
        weight[CatBranch] == 0;
        weight[CatCall] inside {[0 : 5]};
        weight[CatCsr] == 0;
        weight[CatIrq] == 0;
        use_vm == 1'b1;
        allow_s == 1'b1;
      }
      if (profile == ProfilePriv) {
        weight[CatPhase] inside {[10 : 20]};
        weight[CatTrap] inside {[15 : 30]};
        weight[CatCsr] inside {[10 : 25]};
        weight[CatIrq] inside {[2 : 6]};
        weight[CatAlu] inside {[5 : 15]};
        weight[CatCall] inside {[0 : 5]};
        weight[CatLocal] inside {[0 : 10]};
        weight[CatChain] == 0;
        weight[CatPair] == 0;
        weight[CatMiss] == 0;
        weight[CatBranch] == 0;
        weight[CatAmo] == 0;
        weight[CatVm] == 0;
        use_vm == 1'b0;
        allow_s == 1'b1;
        allow_u == 1'b1;
      }
      if (profile == ProfileMix) {
        foreach (weight[index]) weight[index] inside {[2 : 20]};
        use_vm == 1'b1;
        allow_s == 1'b1;
        allow_u == 1'b1;
      }
      if (profile != ProfileVm && profile != ProfileMix) use_vm == 1'b0;
      if (profile != ProfileVm && profile != ProfilePriv && profile != ProfileMix) {
        use_delegation == 1'b0;
        allow_s == 1'b0;
        allow_u == 1'b0;
      }
    }

    // Weights of the categories that only the deferred-execution profiles use
    virtual function int unsigned weight_of(category_e category);
      return (category < NumBaseCategories) ? weight[category] : 0;
    endfunction
  endclass

  // Knobs of the deferred-execution profiles. They replace both constraint blocks, so the programs of the
  // other profiles stay as they were.
  class mln_gen_deferred_knobs extends mln_gen_knobs;
    rand int unsigned deferred_weight[NumDeferredCategories];

    constraint sizes_c {
      if (profile == ProfileDefer) target_instructions inside {[2400 : 3600]};
      else target_instructions inside {[900 : 2200]};
      miss_footprint_kib inside {64, 128, 256, 512};
      miss_stride inside {64, 128, 192, 576, 4096, 8192};
      miss_loads_per_iteration inside {[1 : 4]};
      mispredict_percent inside {[50 : 95]};
      alias_percent inside {[10 : 70]};
      pte_edit_percent inside {[10 : 40]};
      function_count inside {[3 : 8]};
      asid inside {[0 : 255]};
      foreach (weight[index]) weight[index] <= 60;
      foreach (deferred_weight[index]) deferred_weight[index] <= 60;
    }

    constraint profile_c {
      weight[CatCall] == 0;
      weight[CatCsr] == 0;
      weight[CatTrap] == 0;
      weight[CatIrq] == 0;
      weight[CatBranch] == 0;
      use_delegation == 1'b0;
      allow_u == 1'b0;

      // Misses that the rest of the block depends on, over more lines than the L1D holds
      if (profile == ProfileDefer) {
        weight[CatMiss] inside {[10 : 20]};
        deferred_weight[CatMissChain - NumBaseCategories] inside {[20 : 40]};
        deferred_weight[CatMissBranch - NumBaseCategories] inside {[20 : 40]};
        deferred_weight[CatStoreAlias - NumBaseCategories] inside {[20 : 40]};
        deferred_weight[CatMissSerial - NumBaseCategories] == 0;
        weight[CatLocal] inside {[5 : 10]};
        weight[CatAlu] inside {[0 : 10]};
        weight[CatChain] inside {[0 : 5]};
        weight[CatPair] inside {[0 : 5]};
        weight[CatAmo] == 0;
        weight[CatVm] == 0;
        weight[CatPhase] == 0;
        miss_footprint_kib >= 128;
        miss_stride inside {64, 128, 192};
        use_vm == 1'b0;
        allow_s == 1'b0;
      }

      // Misses followed by CSR writes, AMOs, fences and page-table edits, in M-mode and S-mode
      if (profile == ProfileSerial) {
        deferred_weight[CatMissSerial - NumBaseCategories] inside {[30 : 50]};
        deferred_weight[CatMissChain - NumBaseCategories] inside {[10 : 20]};
        deferred_weight[CatStoreAlias - NumBaseCategories] inside {[5 : 15]};
        deferred_weight[CatMissBranch - NumBaseCategories] == 0;
        weight[CatAmo] inside {[5 : 15]};
        weight[CatVm] inside {[10 : 20]};
        weight[CatMiss] inside {[5 : 10]};
        weight[CatPhase] inside {[2 : 5]};
        weight[CatAlu] inside {[0 : 5]};
        weight[CatChain] == 0;
        weight[CatPair] == 0;
        weight[CatLocal] == 0;
        use_vm == 1'b1;
        allow_s == 1'b1;
      }
    }

    virtual function int unsigned weight_of(category_e category);
      if (category < NumBaseCategories) return weight[category];
      if (category < NumBaseCategories + NumDeferredCategories) return deferred_weight[category - NumBaseCategories];
      return 0;
    endfunction
  endclass

  // Knobs of the FP profile: FP blocks with integer work and chains on integer misses between them, in
  // M-mode. Like the deferred knobs, they replace both constraint blocks.
  class mln_gen_fp_knobs extends mln_gen_knobs;
    rand int unsigned fp_weight[NumFpCategories];
    rand int unsigned miss_chain_weight;
    rand int unsigned single_percent;
    rand int unsigned dynamic_percent;
    rand int unsigned special_percent;
    rand int unsigned fp_miss_percent;

    constraint sizes_c {
      target_instructions inside {[1500 : 2800]};
      miss_footprint_kib inside {64, 128};
      miss_stride inside {64, 128, 192};
      miss_loads_per_iteration inside {[1 : 4]};
      mispredict_percent inside {[30 : 90]};
      alias_percent inside {[10 : 70]};
      pte_edit_percent inside {[10 : 40]};
      function_count inside {[3 : 8]};
      asid inside {[0 : 255]};
      single_percent inside {[20 : 60]};
      dynamic_percent inside {[20 : 80]};
      special_percent inside {[5 : 25]};
      fp_miss_percent inside {[50 : 90]};
      foreach (weight[index]) weight[index] <= 60;
      foreach (fp_weight[index]) fp_weight[index] <= 60;
      miss_chain_weight <= 60;
    }

    constraint profile_c {
      fp_weight[CatFpArith - CatFpArith] inside {[10 : 25]};
      fp_weight[CatFpChain - CatFpArith] inside {[10 : 25]};
      fp_weight[CatFpMiss - CatFpArith] inside {[20 : 40]};
      fp_weight[CatFpLocal - CatFpArith] inside {[5 : 15]};
      fp_weight[CatFpCsr - CatFpArith] inside {[5 : 15]};
      fp_weight[CatFpDivide - CatFpArith] inside {[4 : 10]};
      miss_chain_weight inside {[2 : 10]};
      weight[CatAlu] inside {[2 : 8]};
      weight[CatChain] inside {[0 : 5]};
      weight[CatPair] inside {[0 : 5]};
      weight[CatLocal] inside {[2 : 8]};
      weight[CatMiss] inside {[0 : 5]};
      weight[CatBranch] == 0;
      weight[CatCall] == 0;
      weight[CatAmo] == 0;
      weight[CatCsr] == 0;
      weight[CatTrap] == 0;
      weight[CatVm] == 0;
      weight[CatPhase] == 0;
      weight[CatIrq] == 0;
      use_vm == 1'b0;
      use_delegation == 1'b0;
      allow_s == 1'b0;
      allow_u == 1'b0;
    }

    virtual function int unsigned weight_of(category_e category);
      if (category < NumBaseCategories) return weight[category];
      if (category == CatMissChain) return miss_chain_weight;
      if (category >= CatFpArith) return fp_weight[category - CatFpArith];
      return 0;
    endfunction
  endclass

  // State shared by the category generators while one program is built
  class mln_gen_context;
    mln_gen_random random;
    mln_gen_knobs knobs;
    mln_gen_item items[$];

    int unsigned label_count;
    int unsigned dynamic;
    int unsigned repeat_factor;
    mode_e mode;
    bit root_user;

    int unsigned machine_traps;
    int unsigned supervisor_traps;

    int unsigned store_offset[$];
    int unsigned store_size[$];

    // Window page model: flags and the page it maps (-1 for the fault page)
    int unsigned page_flags[WindowPages];
    int page_target[WindowPages];

    int unsigned function_cost[$];

    // Loads at the miss pointer, each to a line not touched before
    int unsigned missing_loads;

    function new(mln_gen_random random, mln_gen_knobs knobs);
      this.random = random;
      this.knobs = knobs;
      repeat_factor = 1;
      mode = ModeM;
    endfunction

    // Emission
    function void add(mln_gen_item item, int unsigned cost = 1);
      items.push_back(item);
      dynamic += cost * repeat_factor;
    endfunction

    function void r(string mnemonic, int unsigned rd, int unsigned rs1, int unsigned rs2);
      mln_gen_item item = new(FormatR, mnemonic);
      item.rd = rd;
      item.rs1 = rs1;
      item.rs2 = rs2;
      add(item);
    endfunction

    function void i(string mnemonic, int unsigned rd, int unsigned rs1, longint imm);
      mln_gen_item item = new(FormatI, mnemonic);
      item.rd = rd;
      item.rs1 = rs1;
      item.imm = imm;
      add(item);
    endfunction

    function void load(string mnemonic, int unsigned rd, int unsigned base, longint offset);
      mln_gen_item item = new(FormatLoad, mnemonic);
      item.rd = rd;
      item.rs1 = base;
      item.imm = offset;
      add(item);
    endfunction

    function void store(string mnemonic, int unsigned source, int unsigned base, longint offset);
      mln_gen_item item = new(FormatStore, mnemonic);
      item.rs2 = source;
      item.rs1 = base;
      item.imm = offset;
      add(item);
    endfunction

    function void branch(string mnemonic, int unsigned rs1, int unsigned rs2, string target);
      mln_gen_item item = new(FormatBranch, mnemonic);
      item.rs1 = rs1;
      item.rs2 = rs2;
      item.text = target;
      add(item);
    endfunction

    function void amo(string mnemonic, int unsigned rd, int unsigned source, int unsigned base);
      mln_gen_item item = new(FormatAmo, mnemonic);
      item.rd = rd;
      item.rs2 = source;
      item.rs1 = base;
      add(item);
    endfunction

    function void lr(string mnemonic, int unsigned rd, int unsigned base);
      mln_gen_item item = new(FormatLr, mnemonic);
      item.rd = rd;
      item.rs1 = base;
      add(item);
    endfunction

    function void csr(string mnemonic, int unsigned rd, string name, int unsigned source);
      mln_gen_item item = new(FormatCsr, mnemonic);
      item.rd = rd;
      item.text = name;
      item.rs1 = source;
      add(item);
    endfunction

    function void csr_imm(string mnemonic, int unsigned rd, string name, int unsigned value);
      mln_gen_item item = new(FormatCsrImm, mnemonic);
      item.rd = rd;
      item.text = name;
      item.imm = longint'(value);
      add(item);
    endfunction

    function void bare(string mnemonic);
      mln_gen_item item = new(FormatBare, mnemonic);
      add(item);
    endfunction

    function void li(int unsigned rd, longint unsigned value);
      mln_gen_item item = new(FormatLi, "li");
      item.rd = rd;
      item.imm = longint'(value);
      add(item, value < 64'h800 ? 1 : 4);
    endfunction

    function void la(int unsigned rd, string symbol);
      mln_gen_item item = new(FormatLa, "la");
      item.rd = rd;
      item.text = symbol;
      add(item, 2);
    endfunction

    function void text(string mnemonic, string operands, int unsigned cost = 1);
      mln_gen_item item = new(FormatText, mnemonic);
      item.text = operands;
      add(item, cost);
    endfunction

    function void label(string name);
      mln_gen_item item = new(FormatLabel, "");
      item.text = name;
      add(item, 0);
    endfunction

    function void comment(string note);
      mln_gen_item item = new(FormatComment, "");
      item.text = note;
      add(item, 0);
    endfunction

    function string new_label();
      label_count++;
      return $sformatf(".Lgen%0d", label_count);
    endfunction

    // Registers
    function int unsigned pool();
      return PoolRegs[random.below(NumPoolRegs)];
    endfunction

    function int unsigned pool_except(int unsigned avoid);
      int unsigned choice;
      do choice = pool(); while (choice == avoid);
      return choice;
    endfunction

    // A destination, now and then x0
    function int unsigned destination();
      return random.chance(4) ? RegZero : pool();
    endfunction

    // Loops run on s8 and never nest
    function void loop_begin(string name, int unsigned iterations);
      li(RegLoop, iterations);
      label(name);
      repeat_factor = iterations;
    endfunction

    function void loop_end(string name);
      i("addi", RegLoop, RegLoop, -1);
      branch("bne", RegLoop, RegZero, name);
      repeat_factor = 1;
    endfunction

    // Trap bookkeeping
    function void expect_trap(int unsigned cause);
      if (mode != ModeM && knobs.use_delegation && DelegatedCauses[cause]) begin
        supervisor_traps++;
        dynamic += SupervisorHandlerCost;
      end else begin
        machine_traps++;
        dynamic += MachineHandlerCost;
      end
    endfunction

    function bit in_virtual_memory();
      return knobs.use_vm && mode != ModeM;
    endfunction

    // PTE value of window page index as a constant, or through t4 at run time
    function void pte_to_scratch(int unsigned index);
      if (page_target[index] < 0) begin
        li(RegScratch0, ((HolePa >> 12) << 10) | 64'(page_flags[index]));
      end else begin
        la(RegScratch0, $sformatf("gen_window + %0d", page_target[index] * 4096));
        i("srli", RegScratch0, RegScratch0, 12);
        i("slli", RegScratch0, RegScratch0, 10);
        i("ori", RegScratch0, RegScratch0, page_flags[index]);
      end
    endfunction
  endclass

  // Category generators
  virtual class mln_gen_sequence;
    pure virtual function bit allowed(mln_gen_context state);
    pure virtual function void build(mln_gen_context state);
  endclass

  class mln_gen_alu_sequence extends mln_gen_sequence;
    static function mln_gen_item make_op(mln_gen_random random, int unsigned rd, int unsigned rs1,
                                         int unsigned rs2);
      static string register_ops[28] = '{
        "add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
        "addw", "subw", "sllw", "srlw", "sraw",
        "mul", "mulh", "mulhsu", "mulhu", "mulw",
        "div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"
      };
      static string immediate_ops[7] = '{"addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"};
      static string shift_ops[3] = '{"slli", "srli", "srai"};
      static string word_shift_ops[3] = '{"slliw", "srliw", "sraiw"};
      mln_gen_item item;
      case (random.below(10))
        0, 1, 2, 3: begin
          item = new(FormatR, register_ops[random.below(28)]);
          item.rs2 = rs2;
        end
        4, 5: begin
          item = new(FormatI, immediate_ops[random.below(7)]);
          item.imm = random.immediate();
        end
        6: begin
          item = new(FormatI, shift_ops[random.below(3)]);
          item.imm = random.chance(30) ? 63 : random.below(64);
        end
        7: begin
          item = new(FormatI, word_shift_ops[random.below(3)]);
          item.imm = random.chance(30) ? 31 : random.below(32);
        end
        8: begin
          item = new(FormatText, "lui");
          item.text = $sformatf("%s, 0x%0h", reg_name(rd), random.below(1 << 20));
        end
        default: begin
          item = new(FormatR, "add");
          item.rs2 = rs2;
        end
      endcase
      item.rd = rd;
      item.rs1 = rs1;
      return item;
    endfunction

    static function void random_op(mln_gen_context state, int unsigned rd, int unsigned rs1, int unsigned rs2);
      state.add(make_op(state.random, rd, rs1, rs2));
    endfunction

    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(4, 16);
      state.comment("alu");
      for (int unsigned index = 0; index < count; index++) begin
        if (state.random.chance(5)) begin
          state.text("auipc", $sformatf("%s, 0x%0h", reg_name(state.pool()), state.random.below(16)));
        end else begin
          random_op(state, state.destination(), state.pool(), state.pool());
        end
      end
    endfunction
  endclass

  class mln_gen_chain_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(6, 20);
      int unsigned previous = state.pool();
      state.comment("dependent chain");
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned next = state.pool_except(previous);
        case (state.random.below(6))
          // load at an address taken from the previous result
          0: begin
            state.i("andi", RegScratch0, previous, LocalBytes - 8);
            state.r("add", RegScratch0, RegScratch0, RegLocalBase);
            state.load("ld", next, RegScratch0, 0);
          end
          1: state.r(state.random.chance(50) ? "mul" : "mulw", next, previous, state.pool());
          2: state.i("addi", next, previous, state.random.immediate());
          default: begin
            if (state.random.chance(50)) begin
              mln_gen_alu_sequence::random_op(state, next, previous, state.pool());
            end else begin
              mln_gen_alu_sequence::random_op(state, next, state.pool(), previous);
            end
          end
        endcase
        previous = next;
      end
    endfunction
  endclass

  // Independent pairs of a producer and a consumer, as the cascade issues them
  class mln_gen_pair_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      static string first_ops[6] = '{"add", "sub", "xor", "or", "and", "addw"};
      string name = state.new_label();
      int unsigned pairs = state.random.range(2, 8);
      state.comment("dependent add pairs");
      state.loop_begin(name, state.random.range(4, 24));
      for (int unsigned index = 0; index < pairs; index++) begin
        int unsigned producer = state.pool();
        int unsigned consumer = state.pool_except(producer);
        if (state.random.chance(70)) begin
          state.r("add", producer, state.pool(), state.pool());
        end else if (state.random.chance(50)) begin
          state.i("addi", producer, state.pool(), state.random.immediate());
        end else begin
          state.r(first_ops[state.random.below(6)], producer, state.pool(), state.pool());
        end
        if (state.random.chance(70)) begin
          state.r("add", consumer, producer, state.pool());
        end else begin
          mln_gen_alu_sequence::random_op(state, consumer, state.pool(), producer);
        end
      end
      state.loop_end(name);
    endfunction
  endclass

  // Loads over a region larger than the L1D, every line touched for the first time
  class mln_gen_miss_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      static string load_ops[7] = '{"ld", "lw", "lwu", "lh", "lhu", "lb", "lbu"};
      static int unsigned load_size[7] = '{8, 4, 4, 2, 2, 1, 1};
      string name = state.new_label();
      string fits = state.new_label();
      int unsigned loads = state.knobs.miss_loads_per_iteration;
      int unsigned stride = state.knobs.miss_stride;
      int unsigned footprint = state.knobs.miss_footprint_kib * 1024;
      int unsigned iterations = state.random.range(4, 24);
      int unsigned consumed;

      while (iterations > 1 && iterations * loads * stride > footprint) iterations--;
      consumed = iterations * loads * stride;
      state.comment("miss-heavy loads");

      // restart at the bottom of the region when this block would run past it
      state.la(RegScratch0, $sformatf("gen_miss + %0d", footprint - consumed));
      state.branch("bleu", RegMissPointer, RegScratch0, fits);
      state.la(RegMissPointer, "gen_miss");
      state.label(fits);
      state.li(RegScratch2, stride);

      state.loop_begin(name, iterations);
      for (int unsigned index = 0; index < loads; index++) begin
        int unsigned kind = state.random.below(7);
        int unsigned offset = state.random.below(64 / load_size[kind]) * load_size[kind];
        int unsigned rd = state.pool();
        if (state.random.chance(15)) begin
          state.store(kind < 3 ? "sd" : "sb", state.pool(), RegMissPointer, kind < 3 ? offset & ~7 : offset);
        end else begin
          state.load(load_ops[kind], rd, RegMissPointer, offset);
          state.missing_loads += iterations;
          if (state.random.chance(30)) state.r("add", state.pool_except(rd), rd, state.pool());
        end
        state.r("add", RegMissPointer, RegMissPointer, RegScratch2);
      end
      state.loop_end(name);
    endfunction
  endclass

  // Loads and stores in a small region, many of them on bytes stored just before
  class mln_gen_local_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    static function string store_op(int unsigned size);
      case (size)
        1: return "sb";
        2: return "sh";
        4: return "sw";
        default: return "sd";
      endcase
    endfunction

    static function string load_op(int unsigned size, bit is_unsigned);
      case (size)
        1: return is_unsigned ? "lbu" : "lb";
        2: return is_unsigned ? "lhu" : "lh";
        4: return is_unsigned ? "lwu" : "lw";
        default: return "ld";
      endcase
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(6, 20);
      state.comment("local loads and stores");
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned size = 1 << state.random.below(4);
        int unsigned offset;
        if (state.store_offset.size() > 0 && state.random.chance(state.knobs.alias_percent)) begin
          int unsigned pick = state.random.below(state.store_offset.size());
          int unsigned old_offset = state.store_offset[pick];
          int unsigned old_size = state.store_size[pick];
          if (size <= old_size) begin
            offset = old_offset + state.random.below(old_size / size) * size;
          end else begin
            offset = old_offset & ~(size - 1);
          end
        end else begin
          offset = state.random.below(LocalBytes / size) * size;
        end

        if (state.random.chance(50)) begin
          state.store(store_op(size), state.pool(), RegLocalBase, offset);
          state.store_offset.push_back(offset);
          state.store_size.push_back(size);
          if (state.store_offset.size() > 8) begin
            void'(state.store_offset.pop_front());
            void'(state.store_size.pop_front());
          end
        end else begin
          state.load(load_op(size, state.random.chance(50)), state.destination(), RegLocalBase, offset);
        end
      end
    endfunction
  endclass

  // Branches on a shuffled register, so their direction is close to a coin toss
  class mln_gen_branch_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    static function void shuffle(mln_gen_context state);
      state.i("slli", RegScratch0, RegShuffle, 13);
      state.r("xor", RegShuffle, RegShuffle, RegScratch0);
      state.i("srli", RegScratch0, RegShuffle, 7);
      state.r("xor", RegShuffle, RegShuffle, RegScratch0);
      state.i("slli", RegScratch0, RegShuffle, 17);
      state.r("xor", RegShuffle, RegShuffle, RegScratch0);
    endfunction

    virtual function void build(mln_gen_context state);
      static string compare_ops[6] = '{"beq", "bne", "blt", "bge", "bltu", "bgeu"};
      string name = state.new_label();
      int unsigned branches = state.random.range(1, 4);
      state.comment("branches");
      state.loop_begin(name, state.random.range(8, 32));
      shuffle(state);
      for (int unsigned index = 0; index < branches; index++) begin
        string skip = state.new_label();
        int unsigned skipped = state.random.range(1, 4);
        if (state.random.chance(state.knobs.mispredict_percent)) begin
          state.i("srli", RegScratch1, RegShuffle, state.random.range(3, 60));
          state.i("andi", RegScratch1, RegScratch1, 1);
          state.branch(state.random.chance(50) ? "beq" : "bne", RegScratch1, RegZero, skip);
        end else if (state.random.chance(50)) begin
          // taken once in eight iterations
          state.i("andi", RegScratch1, RegLoop, 7);
          state.branch("bne", RegScratch1, RegZero, skip);
        end else begin
          state.branch(compare_ops[state.random.below(6)], state.pool(), state.pool(), skip);
        end
        // a skipped region counts as executed, which overestimates the length a little
        for (int unsigned op = 0; op < skipped; op++) begin
          mln_gen_alu_sequence::random_op(state, state.pool(), state.pool(), state.pool());
        end
        state.label(skip);
      end
      state.loop_end(name);
    endfunction
  endclass

  // Calls into the generated functions, direct and through a register
  class mln_gen_call_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return state.function_cost.size() > 0;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned calls = state.random.range(1, 3);
      state.comment("calls");
      for (int unsigned index = 0; index < calls; index++) begin
        int unsigned callee = state.random.below(state.function_cost.size());
        if (state.random.chance(30)) begin
          state.la(RegScratch0, $sformatf("gen_function_%0d", callee));
          state.text("jalr", "ra, 0(t4)");
        end else begin
          state.text("call", $sformatf("gen_function_%0d", callee), 0);
          state.dynamic += 1;
        end
        state.dynamic += state.function_cost[callee];
      end
    endfunction
  endclass

  // AMOs and LR/SC on a small region at s10
  class mln_gen_amo_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    static function string ordering(mln_gen_random random);
      case (random.below(4))
        0: return ".aq";
        1: return ".rl";
        2: return ".aqrl";
        default: return "";
      endcase
    endfunction

    virtual function void build(mln_gen_context state);
      static string amo_ops[9] = '{
        "amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu", "amomaxu"
      };
      int unsigned count = state.random.range(3, 10);
      state.comment("atomics");
      for (int unsigned index = 0; index < count; index++) begin
        bit is_double = state.random.chance(50);
        string width = is_double ? ".d" : ".w";
        int unsigned size = is_double ? 8 : 4;
        int unsigned offset = state.random.below(AmoBytes / size) * size;
        int unsigned value = state.pool();
        int unsigned status = state.pool();
        state.i("addi", RegScratch0, RegAmoBase, offset);
        case (state.random.below(6))
          0, 1, 2: begin
            state.amo({amo_ops[state.random.below(9)], width, ordering(state.random)},
                        state.destination(), state.pool(), RegScratch0);
          end
          3: begin
            int unsigned loaded = state.pool();
            state.lr({"lr", width, ordering(state.random)}, loaded, RegScratch0);
            if (state.random.chance(50)) state.i("addi", value, loaded, state.random.range(-8, 8));
            state.amo({"sc", width, ordering(state.random)}, status, value, RegScratch0);
          end
          // a second SC finds no reservation and fails
          4: begin
            state.lr({"lr", width}, state.pool(), RegScratch0);
            state.amo({"sc", width}, status, value, RegScratch0);
            state.amo({"sc", width}, state.pool_except(status), value, RegScratch0);
          end
          default: begin
            string retry = state.new_label();
            int unsigned loaded = state.pool_except(status);
            int unsigned updated = state.pool_except(status);
            state.label(retry);
            state.lr({"lr", width, ".aq"}, loaded, RegScratch0);
            state.i("addi", updated, loaded, 1);
            state.amo({"sc", width, ".rl"}, status, updated, RegScratch0);
            state.branch("bne", status, RegZero, retry);
          end
        endcase
        if (state.random.chance(30)) begin
          state.load(is_double ? "ld" : "lw", state.pool(), RegAmoBase, offset);
        end
      end
    endfunction
  endclass

  // CSR reads and writes that QEMU and the core agree on
  class mln_gen_csr_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return state.mode != ModeU;
    endfunction

    virtual function void build(mln_gen_context state);
      static string machine_rw[2] = '{"mscratch", "sscratch"};
      static string machine_epc[2] = '{"mepc", "sepc"};
      static string machine_read[8] = '{"misa", "mhartid", "mstatus", "mtvec", "medeleg", "mcause", "mtval", "stvec"};
      static string supervisor_rw[1] = '{"sscratch"};
      static string supervisor_epc[1] = '{"sepc"};
      static string supervisor_read[5] = '{"sstatus", "stvec", "scause", "stval", "satp"};
      static string rw_ops[3] = '{"csrrw", "csrrs", "csrrc"};
      int unsigned count = state.random.range(2, 8);
      bit machine = state.mode == ModeM;
      state.comment("csr accesses");
      for (int unsigned index = 0; index < count; index++) begin
        string name;
        case (state.random.below(6))
          0: begin
            name = machine ? machine_read[state.random.below(8)] : supervisor_read[state.random.below(5)];
            state.csr("csrrs", state.pool(), name, RegZero);
          end
          1: begin
            name = machine ? machine_rw[state.random.below(2)] : supervisor_rw[0];
            state.csr_imm({rw_ops[state.random.below(3)], "i"}, state.destination(), name, state.random.below(32));
          end
          // QEMU keeps bit 0 of xepc where the core reads it as zero, so write even values only
          5: begin
            name = machine ? machine_epc[state.random.below(2)] : supervisor_epc[0];
            state.i("andi", RegScratch0, state.pool(), -2);
            state.csr(rw_ops[state.random.below(3)], state.destination(), name, RegScratch0);
          end
          // MXR only, because SUM stays set under translation
          2: begin
            state.li(RegScratch0, 64'd1 << 19);
            state.csr(state.random.chance(50) ? "csrrs" : "csrrc", state.destination(),
                        machine ? "mstatus" : "sstatus", RegScratch0);
          end
          default: begin
            name = machine ? machine_rw[state.random.below(2)] : supervisor_rw[0];
            state.csr(rw_ops[state.random.below(3)], state.destination(), name, state.pool());
          end
        endcase
      end
    endfunction
  endclass

  // One exception raised on purpose and skipped by its handler
  class mln_gen_trap_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    // Resume at a label, for traps whose mepc cannot be read back
    static function void fetch_fault(mln_gen_context state, longint unsigned target, int unsigned cause);
      string resume = state.new_label();
      state.text("mln_resume_at", resume, 4);
      state.li(RegScratch0, target);
      state.text("jalr", "zero, 0(t4)");
      state.expect_trap(cause);
      state.label(resume);
      state.text("mln_resume", "MLN_RESUME_SKIP", 3);
    endfunction

    virtual function void build(mln_gen_context state);
      mln_gen_random random = state.random;
      bit translated = state.in_virtual_memory();
      state.comment("trap");
      case (random.below(8))
        0: begin
          state.bare("ecall");
          state.expect_trap(CauseEcallU + int'(state.mode));
        end
        1: begin
          state.bare("ebreak");
          state.expect_trap(CauseBreakpoint);
        end
        2: begin
          if (random.chance(50)) state.text(".word", "0xffffffff");
          else state.text(".half", "0x0000");
          state.expect_trap(CauseIllegal);
        end
        3: begin
          if (state.mode == ModeM) begin
            state.csr("csrrw", RegZero, "mvendorid", state.pool());
          end else if (state.mode == ModeS) begin
            case (random.below(3))
              0: state.csr("csrrs", state.pool(), "mscratch", RegZero);
              1: state.bare("mret");
              default: state.csr("csrrw", RegZero, "medeleg", RegZero);
            endcase
          end else begin
            case (random.below(4))
              0: state.bare("sret");
              1: state.bare("sfence.vma");
              2: state.csr("csrrs", state.pool(), "sscratch", RegZero);
              default: state.csr("csrrs", state.pool(), "mstatus", RegZero);
            endcase
          end
          state.expect_trap(CauseIllegal);
        end
        4: begin
          longint unsigned address;
          int unsigned kind;
          if (translated) begin
            address = FaultPa + 64'(random.below(512) * 8);
          end else begin
            case (random.below(3))
              0: address = 64'(random.below(512) * 8);
              1: address = FaultPa + 64'(random.below(4096) * 8);
              default: address = state.mode == ModeM ? 64'h100_0000_0000 : FaultPa;
            endcase
          end
          kind = random.below(4);
          // A store or AMO faults only in the I/O hole or beyond the physical address range
          if ((kind < 2) && !translated && (address >= FaultPa) && (address < 64'h100_0000_0000)) begin
            address = HolePa + (address & 64'hff8);
          end else if ((kind < 2) && translated) begin
            kind = 2;
          end
          state.li(RegScratch0, address);
          case (kind)
            0: begin
              state.store("sd", state.pool(), RegScratch0, 0);
              state.expect_trap(CauseStoreAccess);
            end
            1: begin
              state.amo("amoadd.d", state.destination(), state.pool(), RegScratch0);
              state.expect_trap(CauseStoreAccess);
            end
            default: begin
              state.load("ld", state.pool(), RegScratch0, 0);
              state.expect_trap(CauseLoadAccess);
            end
          endcase
        end
        5: fetch_fault(state, FaultPa + 64'(random.below(256) * 4), CauseFetchAccess);
        default: begin
          // misaligned atomics trap in QEMU as in the core
          int unsigned offset = random.below(AmoBytes / 8) * 8 + random.range(1, 3);
          state.i("addi", RegScratch0, RegAmoBase, offset);
          case (random.below(3))
            0: begin
              state.lr(random.chance(50) ? "lr.w" : "lr.d", state.pool(), RegScratch0);
              state.expect_trap(CauseLoadMisaligned);
            end
            1: begin
              state.amo(random.chance(50) ? "sc.w" : "sc.d", state.pool(), state.pool(), RegScratch0);
              state.expect_trap(CauseStoreMisaligned);
            end
            default: begin
              state.amo(random.chance(50) ? "amoor.w" : "amoswap.d", state.destination(), state.pool(), RegScratch0);
              state.expect_trap(CauseStoreMisaligned);
            end
          endcase
        end
      endcase
    endfunction
  endclass

  // Window accesses through edited PTEs, page faults and sfence.vma
  class mln_gen_vm_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return state.knobs.use_vm;
    endfunction

    static function int unsigned random_flags(mln_gen_random random);
      int unsigned flags;
      // no window page is executable, so a jump into the window always faults
      case (random.below(7))
        0: flags = 0;
        1: flags = PteV | PteR;
        2: flags = PteV | PteW;
        default: flags = PteV | PteR | PteW;
      endcase
      if (random.chance(60)) flags |= PteA;
      if (random.chance(50) && (flags & PteW) != 0) flags |= PteD;
      return flags | PteU;
    endfunction

    static function void edit(mln_gen_context state);
      int unsigned page = state.random.below(WindowPages);
      if (state.random.chance(15)) begin
        // the fault page always has A and D, so no A/D update races its access fault
        state.page_target[page] = -1;
        state.page_flags[page] = PteV | PteR | PteW | PteA | PteD | PteU;
      end else begin
        state.page_target[page] = int'(state.random.below(WindowPages));
        state.page_flags[page] = random_flags(state.random);
      end
      state.pte_to_scratch(page);
      state.la(RegScratch1, "gen_pt_level0");
      state.store("sd", RegScratch0, RegScratch1, page * 8);
      case (state.random.below(3))
        0: state.bare("sfence.vma");
        1: begin
          state.li(RegScratch2, WindowVa + 64'(page) * 4096);
          state.text("sfence.vma", "t6, zero");
        end
        default: begin
          state.li(RegScratch2, state.knobs.asid);
          state.text("sfence.vma", "zero, t6");
        end
      endcase
    endfunction

    static function void access(mln_gen_context state);
      int unsigned page = state.random.below(WindowPages);
      int unsigned flags = state.page_flags[page];
      bit valid = (flags & PteV) != 0 && !((flags & PteW) != 0 && (flags & PteR) == 0);
      bit readable = valid && (flags & PteR) != 0;
      bit writable = readable && (flags & PteW) != 0;
      bit fault_page = state.page_target[page] < 0;
      int unsigned offset = state.random.below(256) * 8;
      state.li(RegScratch0, 64'(page) * 4096);
      state.r("add", RegScratch0, RegScratch0, RegWindowBase);
      case (state.random.below(4))
        0, 1: begin
          state.load(state.random.chance(50) ? "ld" : "lwu", state.pool(), RegScratch0, offset);
          if (!readable) state.expect_trap(CauseLoadPage);
          else if (fault_page) state.expect_trap(CauseLoadAccess);
        end
        2: begin
          state.store(state.random.chance(50) ? "sd" : "sw", state.pool(), RegScratch0, offset);
          if (!writable) state.expect_trap(CauseStorePage);
          else if (fault_page) state.expect_trap(CauseStoreAccess);
        end
        default: begin
          state.i("addi", RegScratch0, RegScratch0, offset);
          state.amo("amoadd.d", state.destination(), state.pool(), RegScratch0);
          if (!writable) state.expect_trap(CauseStorePage);
          else if (fault_page) state.expect_trap(CauseStoreAccess);
        end
      endcase
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(3, 8);
      state.comment("virtual memory");
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned choice = state.random.below(100);
        if (state.mode == ModeU || (state.mode == ModeS && choice >= state.knobs.pte_edit_percent)) begin
          if (state.mode != ModeM && state.random.chance(8)) begin
            mln_gen_trap_sequence::fetch_fault(state, WindowVa + 64'(state.random.below(WindowPages)) * 4096,
                                               CauseFetchPage);
          end else begin
            access(state);
          end
        end else if (state.random.chance(25)) begin
          state.la(RegScratch1, "gen_pt_level0");
          state.load("ld", state.pool(), RegScratch1, state.random.below(WindowPages) * 8);
        end else begin
          edit(state);
        end
      end
    endfunction
  endclass

  // Move to another privilege mode through M
  class mln_gen_phase_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return state.knobs.allow_s || state.knobs.allow_u;
    endfunction

    static function void switch_to(mln_gen_context state, mode_e target);
      string in_machine = state.new_label();
      string entered = state.new_label();
      if (target == state.mode) return;
      state.comment($sformatf("enter %s-mode", mode_name(target)));
      if (state.mode != ModeM) begin
        state.text("mln_resume_in_m", in_machine, 4);
        state.bare("ecall");
        state.expect_trap(CauseEcallU + int'(state.mode));
        state.mode = ModeM;
        state.label(in_machine);
        state.text("mln_resume", "MLN_RESUME_SKIP", 3);
      end
      if (target == ModeM) return;

      // S-mode cannot fetch from a user page, so the RAM gigapage carries U only in U-mode
      if (state.knobs.use_vm && state.root_user != (target == ModeU)) begin
        state.root_user = target == ModeU;
        state.li(RegScratch0, GigaPte | (state.root_user ? PteU : 0) | PteV | PteR | PteW | PteX | PteA | PteD);
        state.la(RegScratch1, "gen_pt_root");
        state.store("sd", RegScratch0, RegScratch1, 16);
        state.bare("sfence.vma");
      end
      state.li(RegScratch0, 64'd3 << 11);
      state.csr("csrrc", RegZero, "mstatus", RegScratch0);
      if (target == ModeS) begin
        state.li(RegScratch0, 64'd1 << 11);
        state.csr("csrrs", RegZero, "mstatus", RegScratch0);
      end
      state.la(RegScratch0, entered);
      state.csr("csrrw", RegZero, "mepc", RegScratch0);
      state.bare("mret");
      state.label(entered);
      state.mode = target;
    endfunction

    virtual function void build(mln_gen_context state);
      mode_e choices[$];
      if (state.mode != ModeM) choices.push_back(ModeM);
      if (state.knobs.allow_s && state.mode != ModeS) choices.push_back(ModeS);
      if (state.knobs.allow_u && state.mode != ModeU) choices.push_back(ModeU);
      switch_to(state, choices[state.random.below(choices.size())]);
    endfunction
  endclass

  // Interrupt made pending while masked, then opened at a chosen instruction
  class mln_gen_irq_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return state.mode == ModeM;
    endfunction

    virtual function void build(mln_gen_context state);
      bit timer = state.random.chance(50);
      state.comment(timer ? "timer interrupt" : "software interrupt");

      // an mret can leave MIE set in M-mode, which would take the interrupt before the wfi
      state.csr_imm("csrrci", RegZero, "mstatus", 8);
      state.li(RegScratch0, timer ? 128 : 8);
      state.csr("csrrw", RegZero, "mie", RegScratch0);
      if (timer) begin
        state.li(RegScratch0, 64'h200_4000);
        state.store("sd", RegZero, RegScratch0, 0);
      end else begin
        state.li(RegScratch0, 64'h200_0000);
        state.li(RegScratch1, 1);
        state.store("sw", RegScratch1, RegScratch0, 0);
      end
      state.bare("wfi");
      state.csr_imm("csrrsi", RegZero, "mstatus", 8);
      state.expect_trap(0);
      for (int unsigned index = state.random.range(1, 3); index > 0; index--) begin
        mln_gen_alu_sequence::random_op(state, state.pool(), state.pool(), state.pool());
      end
      state.csr_imm("csrrci", RegZero, "mstatus", 8);
      state.csr("csrrw", RegZero, "mie", RegZero);
    endfunction
  endclass

  // One load at the miss pointer, which then moves on by the miss stride. The pointer starts again at the
  // bottom of the region when the next count loads would run past its end.
  class mln_gen_missing_load;
    static function void guard(mln_gen_context state, int unsigned count);
      string fits = state.new_label();
      int unsigned footprint = state.knobs.miss_footprint_kib * 1024;
      int unsigned consumed = count * state.knobs.miss_stride;
      if (consumed >= footprint) consumed = footprint - state.knobs.miss_stride;
      state.la(RegScratch0, $sformatf("gen_miss + %0d", footprint - consumed));
      state.branch("bleu", RegMissPointer, RegScratch0, fits);
      state.la(RegMissPointer, "gen_miss");
      state.label(fits);
    endfunction

    static function void emit(mln_gen_context state, int unsigned rd);
      int unsigned offset = state.random.below(8) * 8;
      state.load("ld", rd, RegMissPointer, offset);
      state.missing_loads += state.repeat_factor;
      state.li(RegScratch2, state.knobs.miss_stride);
      state.r("add", RegMissPointer, RegMissPointer, RegScratch2);
    endfunction
  endclass

  // A chain that starts at a missing load, so every step defers behind it
  class mln_gen_miss_chain_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(3, 12);
      int unsigned previous = state.pool();
      state.comment("chain on a missing load");
      mln_gen_missing_load::guard(state, 1);
      mln_gen_missing_load::emit(state, previous);
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned next = state.pool_except(previous);
        case (state.random.below(8))
          // load whose address comes from the chain
          0, 1: begin
            state.i("andi", RegScratch0, previous, LocalBytes - 8);
            state.r("add", RegScratch0, RegScratch0, RegLocalBase);
            state.load("ld", next, RegScratch0, 0);
          end
          2: state.r(state.random.chance(50) ? "mul" : "mulw", next, previous, state.pool());
          3: state.r(state.random.chance(50) ? "divu" : "remw", next, state.pool(), previous);
          // independent work between the links
          4: mln_gen_alu_sequence::random_op(state, state.pool_except(previous), state.pool(), state.pool());
          default: begin
            if (state.random.chance(50)) mln_gen_alu_sequence::random_op(state, next, previous, state.pool());
            else mln_gen_alu_sequence::random_op(state, next, state.pool(), previous);
          end
        endcase
        if (state.random.chance(20)) begin
          state.i("andi", RegScratch0, previous, (LocalBytes / 2) - 8);
          state.r("add", RegScratch0, RegScratch0, RegLocalBase);
          state.store("sd", next, RegScratch0, 0);
        end
        previous = next;
      end
    endfunction
  endclass

  // A loop of branches on a missing load mixed with the shuffled register, so they resolve only at replay
  // and go either way at random
  class mln_gen_miss_branch_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      string name = state.new_label();
      int unsigned iterations = state.random.range(6, 24);
      int unsigned branches = state.random.range(1, 3);
      state.comment("branches on missing loads");
      mln_gen_missing_load::guard(state, iterations);
      state.loop_begin(name, iterations);
      mln_gen_branch_sequence::shuffle(state);
      for (int unsigned index = 0; index < branches; index++) begin
        string skip = state.new_label();
        int unsigned loaded = state.pool();
        mln_gen_missing_load::emit(state, loaded);
        state.r("xor", RegScratch1, loaded, RegShuffle);
        if (state.random.chance(state.knobs.mispredict_percent)) begin
          state.i("srli", RegScratch1, RegScratch1, state.random.range(3, 60));
          state.i("andi", RegScratch1, RegScratch1, 1);
          state.branch(state.random.chance(50) ? "beq" : "bne", RegScratch1, RegZero, skip);
        end else begin
          state.branch(state.random.chance(50) ? "blt" : "bgeu", RegScratch1, state.pool(), skip);
        end
        for (int unsigned op = state.random.range(1, 4); op > 0; op--) begin
          mln_gen_alu_sequence::random_op(state, state.pool_except(loaded), state.pool(), state.pool());
        end
        if (state.random.chance(30)) state.r("add", state.pool(), loaded, state.pool());
        state.label(skip);
      end
      state.loop_end(name);
    endfunction
  endclass

  // A store whose address or data waits for a missing load, then younger loads and stores to the same bytes
  class mln_gen_store_alias_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      static string sizes[4] = '{"sd", "sw", "sh", "sb"};
      int unsigned loaded = state.pool();
      int unsigned offset = state.random.below(LocalBytes / 16) * 8;
      int unsigned count = state.random.range(2, 6);
      state.comment("stores aliasing a deferred store");
      mln_gen_missing_load::guard(state, 1);
      mln_gen_missing_load::emit(state, loaded);

      // Mostly the mask is zero, so the address is known to alias once the load returns
      state.i("andi", RegScratch0, loaded, state.random.chance(70) ? 0 : (LocalBytes / 2) - 8);
      state.r("add", RegScratch0, RegScratch0, RegLocalBase);
      if (state.random.chance(50)) begin
        state.store("sd", state.pool(), RegScratch0, offset);
      end else begin
        int unsigned value = state.pool_except(loaded);
        state.r("add", value, loaded, state.pool());
        state.store("sd", value, RegLocalBase, offset);
      end
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned kind = state.random.below(4);
        int unsigned size = 8 >> kind;
        int unsigned inner = offset + state.random.below(8 / size) * size;
        case (state.random.below(3))
          0: state.store(sizes[kind], state.pool_except(loaded), RegLocalBase, inner);
          1: state.load(mln_gen_local_sequence::load_op(size, state.random.chance(50)), state.pool_except(loaded),
                        RegLocalBase, inner);
          default: state.load("ld", state.pool_except(loaded), RegLocalBase, offset);
        endcase
      end
    endfunction
  endclass

  // A missing load, a little independent work, then an instruction that must wait until nothing is
  // speculative: a CSR write, an AMO, an LR/SC pair, a fence or a page-table edit
  class mln_gen_miss_serial_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return state.mode != ModeU;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned loaded = state.pool();
      bit machine = state.mode == ModeM;
      state.comment("serializing instruction behind a missing load");
      mln_gen_missing_load::guard(state, 1);
      mln_gen_missing_load::emit(state, loaded);
      for (int unsigned op = state.random.range(0, 3); op > 0; op--) begin
        mln_gen_alu_sequence::random_op(state, state.pool_except(loaded), state.pool(), state.pool());
      end
      case (state.random.below(7))
        0, 1: state.csr(state.random.chance(50) ? "csrrw" : "csrrs", state.pool_except(loaded),
                        machine ? "mscratch" : "sscratch", state.pool());
        2: begin
          state.li(RegScratch0, 64'd1 << 19);
          state.csr(state.random.chance(50) ? "csrrs" : "csrrc", state.pool_except(loaded),
                    machine ? "mstatus" : "sstatus", RegScratch0);
        end
        3: begin
          state.i("addi", RegScratch0, RegAmoBase, state.random.below(AmoBytes / 8) * 8);
          state.amo("amoadd.d", state.pool_except(loaded), loaded, RegScratch0);
        end
        4: begin
          int unsigned status = state.pool_except(loaded);
          state.i("addi", RegScratch0, RegAmoBase, state.random.below(AmoBytes / 8) * 8);
          state.lr("lr.d", state.pool_except(status), RegScratch0);
          state.amo("sc.d", status, loaded, RegScratch0);
        end
        5: state.bare(state.random.chance(50) ? "fence" : "fence.i");
        default: begin
          if (state.knobs.use_vm) mln_gen_vm_sequence::edit(state);
          else state.bare("fence");
        end
      endcase
      if (state.random.chance(50)) state.r("add", state.pool(), loaded, state.pool());
    endfunction
  endclass

  // Values, registers and single operations of the FP blocks
  class mln_gen_fp;
    static function mln_gen_fp_knobs knobs_of(mln_gen_context state);
      mln_gen_fp_knobs knobs;
      void'($cast(knobs, state.knobs));
      return knobs;
    endfunction

    static function string name(int unsigned index);
      return $sformatf("f%0d", index);
    endfunction

    static function int unsigned any(mln_gen_context state);
      return state.random.below(32);
    endfunction

    static function int unsigned any_except(mln_gen_context state, int unsigned avoid);
      int unsigned choice;
      do choice = any(state); while (choice == avoid);
      return choice;
    endfunction

    // Doubles near one with the specials over-represented
    static function longint unsigned double_value(mln_gen_random random, int unsigned special_percent);
      if (random.chance(special_percent)) begin
        case (random.below(12))
          0: return 64'h0;
          1: return 64'h8000_0000_0000_0000;
          2: return 64'h7ff0_0000_0000_0000;
          3: return 64'hfff0_0000_0000_0000;
          4: return 64'h7ff8_0000_0000_0000;
          5: return 64'h7ff0_0000_0000_0001;
          6: return 64'h0000_0000_0000_0001;
          7: return 64'h000f_ffff_ffff_ffff;
          8: return 64'h0010_0000_0000_0000;
          9: return 64'h7fef_ffff_ffff_ffff;
          10: return 64'h3ff0_0000_0000_0000;
          default: return random.next();
        endcase
      end
      return (64'(random.below(2)) << 63) | (64'(1023 + random.range(-20, 20)) << 52) | (random.next() >> 12);
    endfunction

    static function int unsigned single_value(mln_gen_random random, int unsigned special_percent);
      if (random.chance(special_percent)) begin
        case (random.below(12))
          0: return 32'h0;
          1: return 32'h8000_0000;
          2: return 32'h7f80_0000;
          3: return 32'hff80_0000;
          4: return 32'h7fc0_0000;
          5: return 32'h7f80_0001;
          6: return 32'h0000_0001;
          7: return 32'h007f_ffff;
          8: return 32'h0080_0000;
          9: return 32'h7f7f_ffff;
          10: return 32'h3f80_0000;
          default: return 32'(random.next());
        endcase
      end
      return (32'(random.below(2)) << 31) | (32'(127 + random.range(-10, 10)) << 23) | 32'(random.next() >> 41);
    endfunction

    // A register value: a NaN-boxed single or a double
    static function longint unsigned register_value(mln_gen_random random, mln_gen_fp_knobs knobs);
      if (random.chance(knobs.single_percent)) begin
        return 64'hffff_ffff_0000_0000 | 64'(single_value(random, knobs.special_percent));
      end
      return double_value(random, knobs.special_percent);
    endfunction

    // A doubleword of memory: a double or two singles
    static function longint unsigned memory_value(mln_gen_random random, mln_gen_fp_knobs knobs);
      if (random.chance(knobs.single_percent)) begin
        return {single_value(random, knobs.special_percent), single_value(random, knobs.special_percent)};
      end
      return double_value(random, knobs.special_percent);
    endfunction

    static function string format_of(bit single);
      return single ? ".s" : ".d";
    endfunction

    static function bit pick_single(mln_gen_context state);
      return state.random.chance(knobs_of(state).single_percent);
    endfunction

    // Rounding-mode operand: none (frm) or a static mode
    static function string rounding(mln_gen_context state, bit dynamic_only = 1'b0);
      static string modes[5] = '{"rne", "rtz", "rdn", "rup", "rmm"};
      if (dynamic_only || state.random.chance(knobs_of(state).dynamic_percent)) return "";
      return {", ", modes[state.random.below(5)]};
    endfunction

    static function void load_register(mln_gen_context state, int unsigned freg);
      state.li(RegScratch0, register_value(state.random, knobs_of(state)));
      state.text("fmv.d.x", $sformatf("%s, t4", name(freg)));
    endfunction

    static function void divide(mln_gen_context state, bit single, int unsigned rd, int unsigned rs1,
                                int unsigned rs2, bit dynamic_only = 1'b0);
      string format = format_of(single);
      if (state.random.chance(30)) begin
        state.text({"fsqrt", format}, $sformatf("%s, %s%s", name(rd), name(rs1), rounding(state, dynamic_only)));
      end else begin
        state.text({"fdiv", format}, $sformatf("%s, %s, %s%s", name(rd), name(rs1), name(rs2),
                                               rounding(state, dynamic_only)));
      end
    endfunction

    // One pipelined operation, conversion, compare or move. Results that are integers go to the pool.
    static function void operation(mln_gen_context state, bit single, int unsigned rd, int unsigned rs1,
                                   int unsigned rs2, int unsigned rs3, bit dynamic_only = 1'b0);
      static string arith_ops[3] = '{"fadd", "fsub", "fmul"};
      static string fused_ops[4] = '{"fmadd", "fmsub", "fnmadd", "fnmsub"};
      static string sign_ops[3] = '{"fsgnj", "fsgnjn", "fsgnjx"};
      static string compare_ops[3] = '{"feq", "flt", "fle"};
      static string integer_types[4] = '{"w", "wu", "l", "lu"};
      mln_gen_random random = state.random;
      string format = format_of(single);
      string fd = name(rd);
      string fs1 = name(rs1);
      string fs2 = name(rs2);
      string fs3 = name(rs3);
      // Forms with four or eight variants weigh more, so that each variant shows up in a few seeds
      case (random.below(28))
        0, 1, 2: state.text({arith_ops[random.below(3)], format},
                            $sformatf("%s, %s, %s%s", fd, fs1, fs2, rounding(state, dynamic_only)));
        3, 4, 5: state.text({fused_ops[random.below(4)], format},
                            $sformatf("%s, %s, %s, %s%s", fd, fs1, fs2, fs3, rounding(state, dynamic_only)));
        6, 7, 24: state.text({random.chance(50) ? "fmin" : "fmax", format}, $sformatf("%s, %s, %s", fd, fs1, fs2));
        8, 9, 25: state.text({sign_ops[random.below(3)], format}, $sformatf("%s, %s, %s", fd, fs1, fs2));
        10, 11: state.text({compare_ops[random.below(3)], format},
                           $sformatf("%s, %s, %s", reg_name(state.destination()), fs1, fs2));
        12: state.text({"fclass", format}, $sformatf("%s, %s", reg_name(state.destination()), fs1));
        13, 14, 15, 16: state.text({"fcvt.", integer_types[random.below(4)], format},
                                   $sformatf("%s, %s%s", reg_name(state.destination()), fs1,
                                             rounding(state, dynamic_only)));
        17, 18, 19, 20: begin
          string source = integer_types[random.below(4)];
          // the exact word conversions to double take no rounding operand in the assembler
          string mode = (!single && (source == "w" || source == "wu")) ? "" : rounding(state, dynamic_only);
          state.text({"fcvt", format, ".", source}, $sformatf("%s, %s%s", fd, reg_name(state.pool()), mode));
        end
        21: begin
          if (single) state.text("fcvt.s.d", $sformatf("%s, %s%s", fd, fs1, rounding(state, dynamic_only)));
          else state.text("fcvt.d.s", $sformatf("%s, %s", fd, fs1));
        end
        22, 23: begin
          if (random.chance(50)) begin
            state.text(single ? "fmv.x.w" : "fmv.x.d", $sformatf("%s, %s", reg_name(state.destination()), fs1));
          end else begin
            state.text(single ? "fmv.w.x" : "fmv.d.x", $sformatf("%s, %s", fd, reg_name(state.pool())));
          end
        end
        default: load_register(state, rd);
      endcase
    endfunction

    static function void integer_work(mln_gen_context state, int unsigned count);
      for (int unsigned op = 0; op < count; op++) begin
        mln_gen_alu_sequence::random_op(state, state.pool(), state.pool(), state.pool());
      end
    endfunction
  endclass

  // Random FP operations on random registers, with a few divides and integer operations among them
  class mln_gen_fp_arith_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(4, 16);
      state.comment("FP operations");
      for (int unsigned index = 0; index < count; index++) begin
        bit single = mln_gen_fp::pick_single(state);
        if (state.random.chance(8)) begin
          mln_gen_fp::divide(state, single, mln_gen_fp::any(state), mln_gen_fp::any(state), mln_gen_fp::any(state));
        end else if (state.random.chance(15)) begin
          mln_gen_fp::integer_work(state, 1);
        end else begin
          mln_gen_fp::operation(state, single, mln_gen_fp::any(state), mln_gen_fp::any(state),
                                mln_gen_fp::any(state), mln_gen_fp::any(state));
        end
      end
    endfunction
  endclass

  // A dependent chain, mostly multiply-adds, through format changes, divides and the integer file, with
  // independent integer work between the links
  class mln_gen_fp_chain_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    static function void link(mln_gen_context state, ref bit single, int unsigned previous, int unsigned next);
      static string fused_ops[4] = '{"fmadd", "fmsub", "fnmadd", "fnmsub"};
      mln_gen_random random = state.random;
      // now and then the other format, so that a register of the wrong width reads as the canonical NaN
      bit as_single = random.chance(5) ? !single : single;
      string format = mln_gen_fp::format_of(as_single);
      string fd = mln_gen_fp::name(next);
      string fp = mln_gen_fp::name(previous);
      string other = mln_gen_fp::name(mln_gen_fp::any(state));
      string third = mln_gen_fp::name(mln_gen_fp::any(state));
      case (random.below(12))
        0, 1, 2, 3: state.text({fused_ops[random.below(4)], format},
                               $sformatf("%s, %s, %s, %s%s", fd, fp, other, third, mln_gen_fp::rounding(state)));
        4, 5: state.text({fused_ops[random.below(4)], format},
                         $sformatf("%s, %s, %s, %s%s", fd, other, third, fp, mln_gen_fp::rounding(state)));
        6: state.text({random.chance(50) ? "fadd" : "fmul", format},
                      $sformatf("%s, %s, %s%s", fd, other, fp, mln_gen_fp::rounding(state)));
        7: mln_gen_fp::divide(state, as_single, next, previous, mln_gen_fp::any(state));
        8: begin
          if (single) state.text("fcvt.d.s", $sformatf("%s, %s", fd, fp));
          else state.text("fcvt.s.d", $sformatf("%s, %s%s", fd, fp, mln_gen_fp::rounding(state)));
          single = !single;
        end
        9: begin
          int unsigned bits = state.pool();
          int unsigned changed = state.pool();
          state.text(single ? "fmv.x.w" : "fmv.x.d", $sformatf("%s, %s", reg_name(bits), fp));
          state.i("xori", changed, bits, random.range(1, 255));
          state.text(single ? "fmv.w.x" : "fmv.d.x", $sformatf("%s, %s", fd, reg_name(changed)));
        end
        10: begin
          int unsigned whole = state.pool();
          state.text({"fcvt.l", format}, $sformatf("%s, %s, rtz", reg_name(whole), fp));
          state.i("addi", whole, whole, random.range(-100, 100));
          state.text({"fcvt", format, ".l"}, $sformatf("%s, %s%s", fd, reg_name(whole), mln_gen_fp::rounding(state)));
        end
        default: begin
          state.text({random.chance(50) ? "flt" : "fle", format},
                     $sformatf("%s, %s, %s", reg_name(state.destination()), fp, other));
          state.text({"fsgnjx", format}, $sformatf("%s, %s, %s", fd, fp, other));
        end
      endcase
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(6, 20);
      int unsigned previous = mln_gen_fp::any(state);
      bit single = mln_gen_fp::pick_single(state);
      state.comment("FP dependent chain");
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned next = state.random.chance(40) ? previous : mln_gen_fp::any(state);
        link(state, single, previous, next);
        if (state.random.chance(50)) mln_gen_fp::integer_work(state, state.random.range(1, 3));
        previous = next;
      end
    endfunction
  endclass

  // A loop of FP loads at the miss pointer (or integer loads moved into the FP file), each feeding
  // multiply-adds, with integer work running ahead, FP stores of the results, compares that branch and
  // addresses taken from FP results
  class mln_gen_fp_miss_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    static function void missing_load(mln_gen_context state, bit single, int unsigned loaded);
      mln_gen_fp_knobs knobs = mln_gen_fp::knobs_of(state);
      if (state.random.chance(knobs.fp_miss_percent)) begin
        if (single) state.text("flw", $sformatf("%s, %0d(s1)", mln_gen_fp::name(loaded), state.random.below(16) * 4));
        else state.text("fld", $sformatf("%s, %0d(s1)", mln_gen_fp::name(loaded), state.random.below(8) * 8));
      end else begin
        int unsigned bits = state.pool();
        state.load("ld", bits, RegMissPointer, state.random.below(8) * 8);
        if (state.random.chance(50)) state.text("fmv.d.x", $sformatf("%s, %s", mln_gen_fp::name(loaded), reg_name(bits)));
        else state.text(single ? "fcvt.s.l" : "fcvt.d.l", $sformatf("%s, %s%s", mln_gen_fp::name(loaded),
                                                                     reg_name(bits), mln_gen_fp::rounding(state)));
      end
      state.missing_loads += state.repeat_factor;
      state.li(RegScratch2, knobs.miss_stride);
      state.r("add", RegMissPointer, RegMissPointer, RegScratch2);
    endfunction

    virtual function void build(mln_gen_context state);
      static string fused_ops[4] = '{"fmadd", "fmsub", "fnmadd", "fnmsub"};
      static string compare_ops[3] = '{"feq", "flt", "fle"};
      mln_gen_random random = state.random;
      string name = state.new_label();
      int unsigned iterations = random.range(2, 8);
      int unsigned loads = random.range(1, 2);
      state.comment("FP loads that miss, feeding FP work");
      // one line more, for the FP stores at the next miss line
      mln_gen_missing_load::guard(state, iterations * loads + 1);
      state.loop_begin(name, iterations);
      for (int unsigned load = 0; load < loads; load++) begin
        bit single = mln_gen_fp::pick_single(state);
        string format = mln_gen_fp::format_of(single);
        int unsigned loaded = mln_gen_fp::any(state);
        int unsigned sum = mln_gen_fp::any_except(state, loaded);
        missing_load(state, single, loaded);
        for (int unsigned step = random.range(2, 8); step > 0; step--) begin
          if (random.chance(70)) begin
            state.text({fused_ops[random.below(4)], format},
                       $sformatf("%s, %s, %s, %s%s", mln_gen_fp::name(sum),
                                 mln_gen_fp::name(random.chance(50) ? loaded : sum),
                                 mln_gen_fp::name(mln_gen_fp::any(state)), mln_gen_fp::name(sum),
                                 mln_gen_fp::rounding(state)));
          end else if (random.chance(30)) begin
            mln_gen_fp::divide(state, single, sum, loaded, mln_gen_fp::any(state));
          end else begin
            mln_gen_fp::operation(state, single, sum, loaded, sum, mln_gen_fp::any(state));
          end
          mln_gen_fp::integer_work(state, random.range(0, 3));
        end

        // an FP store that misses, to the line the next load will read
        if (random.chance(25)) begin
          if (single) state.text("fsw", $sformatf("%s, %0d(s1)", mln_gen_fp::name(sum), random.below(16) * 4));
          else state.text("fsd", $sformatf("%s, %0d(s1)", mln_gen_fp::name(sum), random.below(8) * 8));
        end

        // a deferred FP store, read back at once as an integer
        if (random.chance(40)) begin
          int unsigned offset = random.below(LocalBytes / 8) * 8;
          if (single) state.text("fsw", $sformatf("%s, %0d(s0)", mln_gen_fp::name(sum), offset));
          else state.text("fsd", $sformatf("%s, %0d(s0)", mln_gen_fp::name(sum), offset));
          state.load(single ? "lw" : "ld", state.pool(), RegLocalBase, offset);
        end

        // a branch on a compare of the missing value
        if (random.chance(40)) begin
          string skip = state.new_label();
          int unsigned flag = state.pool();
          state.text({compare_ops[random.below(3)], format}, $sformatf("%s, %s, %s", reg_name(flag),
                     mln_gen_fp::name(loaded), mln_gen_fp::name(mln_gen_fp::any(state))));
          state.branch(random.chance(50) ? "beq" : "bne", flag, RegZero, skip);
          for (int unsigned op = random.range(1, 3); op > 0; op--) begin
            if (random.chance(50)) mln_gen_fp::integer_work(state, 1);
            else mln_gen_fp::operation(state, single, mln_gen_fp::any(state), mln_gen_fp::any(state),
                                       mln_gen_fp::any(state), mln_gen_fp::any(state));
          end
          state.label(skip);
        end

        // a load whose address comes from an FP result
        if (random.chance(20)) begin
          int unsigned whole = state.pool();
          state.text({"fcvt.l", format}, $sformatf("%s, %s, rtz", reg_name(whole), mln_gen_fp::name(sum)));
          state.i("andi", RegScratch0, whole, LocalBytes - 8);
          state.r("add", RegScratch0, RegScratch0, RegLocalBase);
          state.text("fld", $sformatf("%s, 0(t4)", mln_gen_fp::name(mln_gen_fp::any(state))));
        end
      end
      state.loop_end(name);
    endfunction
  endclass

  // FP loads and stores in the local region, most of them on bytes stored just before in the same or the
  // other width, or by integer stores
  class mln_gen_fp_local_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      int unsigned count = state.random.range(4, 12);
      state.comment("FP loads and stores");
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned offset = state.random.below(LocalBytes / 8) * 8;
        int unsigned word = offset + state.random.below(2) * 4;
        string first = mln_gen_fp::name(mln_gen_fp::any(state));
        string second = mln_gen_fp::name(mln_gen_fp::any(state));
        case (state.random.below(7))
          0: begin
            state.text("fsd", $sformatf("%s, %0d(s0)", first, offset));
            state.text("fld", $sformatf("%s, %0d(s0)", second, offset));
          end
          1: begin
            state.text("fsw", $sformatf("%s, %0d(s0)", first, word));
            state.text("flw", $sformatf("%s, %0d(s0)", second, word));
          end
          // two singles read back as one double, and a double read back as a single
          2: begin
            state.text("fsw", $sformatf("%s, %0d(s0)", first, word));
            state.text("fld", $sformatf("%s, %0d(s0)", second, offset));
          end
          3: begin
            state.text("fsd", $sformatf("%s, %0d(s0)", first, offset));
            state.text("flw", $sformatf("%s, %0d(s0)", second, word));
          end
          4: begin
            if (state.random.chance(50)) state.store("sd", state.pool(), RegLocalBase, offset);
            else state.store("sw", state.pool(), RegLocalBase, word);
            state.text("flw", $sformatf("%s, %0d(s0)", second, word));
          end
          5: begin
            if (state.random.chance(50)) begin
              state.text("fsd", $sformatf("%s, %0d(s0)", first, offset));
              state.load("ld", state.pool(), RegLocalBase, offset);
            end else begin
              state.text("fsw", $sformatf("%s, %0d(s0)", first, word));
              state.load(state.random.chance(50) ? "lw" : "lwu", state.pool(), RegLocalBase, word);
            end
          end
          default: begin
            if (state.random.chance(50)) state.text("fld", $sformatf("%s, %0d(s0)", second, offset));
            else state.text("flw", $sformatf("%s, %0d(s0)", second, word));
          end
        endcase
      end
    endfunction
  endclass

  // Flag and rounding-mode accesses, each followed by operations in the dynamic mode, and now and then a
  // dynamic operation under an invalid frm, which traps
  class mln_gen_fp_csr_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      mln_gen_random random = state.random;
      int unsigned count = random.range(1, 4);
      state.comment("FP flags and rounding mode");
      for (int unsigned index = 0; index < count; index++) begin
        case (random.below(9))
          0, 1: state.text("frflags", reg_name(state.pool()));
          2: begin
            if (random.chance(50)) begin
              state.text("fsflags", "zero");
            end else begin
              state.li(RegScratch0, random.below(32));
              state.text("fsflags", $sformatf("%s, t4", reg_name(state.pool())));
            end
          end
          3: state.csr_imm(random.chance(50) ? "csrrsi" : "csrrci", state.destination(), "fflags", random.below(32));
          4: state.text("frrm", reg_name(state.pool()));
          5: begin
            if (random.chance(50)) begin
              state.text("fsrmi", $sformatf("%0d", random.below(5)));
            end else begin
              state.li(RegScratch0, random.below(5));
              state.text("fsrm", $sformatf("%s, t4", reg_name(state.pool())));
            end
          end
          6: state.text("frcsr", reg_name(state.pool()));
          7: begin
            state.li(RegScratch0, (random.below(5) << 5) | random.below(32));
            state.text("fscsr", "t4");
          end
          default: begin
            if (random.chance(30)) begin
              state.text("fsrmi", $sformatf("%0d", random.range(5, 7)));
              state.text(random.chance(50) ? "fadd.d" : "fmul.s", $sformatf("%s, %s, %s",
                         mln_gen_fp::name(mln_gen_fp::any(state)), mln_gen_fp::name(mln_gen_fp::any(state)),
                         mln_gen_fp::name(mln_gen_fp::any(state))));
              state.expect_trap(CauseIllegal);
              state.text("fsrmi", $sformatf("%0d", random.below(5)));
            end else begin
              state.text("frflags", reg_name(state.pool()));
            end
          end
        endcase
        for (int unsigned op = random.range(1, 4); op > 0; op--) begin
          mln_gen_fp::operation(state, mln_gen_fp::pick_single(state), mln_gen_fp::any(state),
                                mln_gen_fp::any(state), mln_gen_fp::any(state), mln_gen_fp::any(state), 1'b1);
        end
      end
    endfunction
  endclass

  // Divides and square roots: back to back with their consumers later, on their own destination, read by
  // the flag registers while running, and overtaken by a younger write of the same register
  class mln_gen_fp_divide_sequence extends mln_gen_sequence;
    virtual function bit allowed(mln_gen_context state);
      return 1'b1;
    endfunction

    virtual function void build(mln_gen_context state);
      mln_gen_random random = state.random;
      state.comment("FP divides and square roots");
      case (random.below(4))
        0: begin
          int unsigned results[$];
          for (int unsigned index = random.range(1, 4); index > 0; index--) begin
            int unsigned result = mln_gen_fp::any(state);
            mln_gen_fp::divide(state, mln_gen_fp::pick_single(state), result, mln_gen_fp::any(state),
                               mln_gen_fp::any(state));
            results.push_back(result);
          end
          mln_gen_fp::integer_work(state, random.range(0, 6));
          foreach (results[index]) begin
            state.text("fadd.d", $sformatf("%s, %s, %s", mln_gen_fp::name(mln_gen_fp::any(state)),
                                           mln_gen_fp::name(results[index]), mln_gen_fp::name(mln_gen_fp::any(state))));
          end
        end
        1: begin
          int unsigned result = mln_gen_fp::any(state);
          bit single = mln_gen_fp::pick_single(state);
          for (int unsigned index = random.range(2, 3); index > 0; index--) begin
            mln_gen_fp::divide(state, single, result, result, mln_gen_fp::any(state));
          end
        end
        2: begin
          mln_gen_fp::divide(state, mln_gen_fp::pick_single(state), mln_gen_fp::any(state),
                             mln_gen_fp::any(state), mln_gen_fp::any(state));
          mln_gen_fp::integer_work(state, random.range(0, 2));
          state.text("frflags", reg_name(state.pool()));
        end
        default: begin
          int unsigned result = mln_gen_fp::any(state);
          bit single = mln_gen_fp::pick_single(state);
          mln_gen_fp::divide(state, single, result, mln_gen_fp::any(state), mln_gen_fp::any(state));
          mln_gen_fp::integer_work(state, random.range(0, 2));
          mln_gen_fp::operation(state, single, result, mln_gen_fp::any(state), mln_gen_fp::any(state),
                                mln_gen_fp::any(state));
          state.text(single ? "fmv.x.w" : "fmv.x.d", $sformatf("%s, %s", reg_name(state.pool()),
                                                              mln_gen_fp::name(result)));
        end
      endcase
    endfunction
  endclass

  // One program: knobs, set-up, weighted blocks and the final checks
  class mln_gen_program;
    profile_e profile;
    int unsigned seed;
    mln_gen_knobs knobs;
    mln_gen_random random;
    mln_gen_context state;
    mln_gen_sequence sequences[NumCategories];
    string function_lines[$];
    longint unsigned local_data[LocalBytes / 8];
    longint unsigned amo_data[AmoBytes / 8];

    function new(profile_e profile, int unsigned seed);
      mln_gen_alu_sequence alu = new();
      mln_gen_chain_sequence chain = new();
      mln_gen_pair_sequence pair = new();
      mln_gen_miss_sequence miss = new();
      mln_gen_local_sequence local_access = new();
      mln_gen_branch_sequence branch = new();
      mln_gen_call_sequence call = new();
      mln_gen_amo_sequence amo = new();
      mln_gen_csr_sequence csr = new();
      mln_gen_trap_sequence trap = new();
      mln_gen_vm_sequence vm = new();
      mln_gen_phase_sequence phase = new();
      mln_gen_irq_sequence irq = new();
      mln_gen_miss_chain_sequence miss_chain = new();
      mln_gen_miss_branch_sequence miss_branch = new();
      mln_gen_store_alias_sequence store_alias = new();
      mln_gen_miss_serial_sequence miss_serial = new();
      mln_gen_fp_arith_sequence fp_arith = new();
      mln_gen_fp_chain_sequence fp_chain = new();
      mln_gen_fp_miss_sequence fp_miss = new();
      mln_gen_fp_local_sequence fp_local = new();
      mln_gen_fp_csr_sequence fp_csr = new();
      mln_gen_fp_divide_sequence fp_divide = new();
      this.profile = profile;
      this.seed = seed;
      sequences[CatAlu] = alu;
      sequences[CatChain] = chain;
      sequences[CatPair] = pair;
      sequences[CatMiss] = miss;
      sequences[CatLocal] = local_access;
      sequences[CatBranch] = branch;
      sequences[CatCall] = call;
      sequences[CatAmo] = amo;
      sequences[CatCsr] = csr;
      sequences[CatTrap] = trap;
      sequences[CatVm] = vm;
      sequences[CatPhase] = phase;
      sequences[CatIrq] = irq;
      sequences[CatMissChain] = miss_chain;
      sequences[CatMissBranch] = miss_branch;
      sequences[CatStoreAlias] = store_alias;
      sequences[CatMissSerial] = miss_serial;
      sequences[CatFpArith] = fp_arith;
      sequences[CatFpChain] = fp_chain;
      sequences[CatFpMiss] = fp_miss;
      sequences[CatFpLocal] = fp_local;
      sequences[CatFpCsr] = fp_csr;
      sequences[CatFpDivide] = fp_divide;
    endfunction

    function bit build();
      if (profile == ProfileDefer || profile == ProfileSerial) begin
        mln_gen_deferred_knobs deferred = new();
        knobs = deferred;
      end else if (profile == ProfileFp) begin
        mln_gen_fp_knobs fp = new();
        knobs = fp;
      end else begin
        knobs = new();
      end
      knobs.profile = profile;
      knobs.srandom(seed * 7 + int'(profile));
      if (knobs.randomize() == 0) return 1'b0;
      random = new({32'(profile), seed});
      state = new(random, knobs);
      foreach (local_data[index]) begin
        if (profile == ProfileFp) local_data[index] = mln_gen_fp::memory_value(random, mln_gen_fp::knobs_of(state));
        else local_data[index] = random.value();
      end
      foreach (amo_data[index]) amo_data[index] = random.value();

      build_functions();
      build_setup();
      while (state.dynamic < knobs.target_instructions || state.missing_loads < minimum_missing_loads()) begin
        category_e category = pick_category();
        sequences[category].build(state);
      end
      build_finish();
      return 1'b1;
    endfunction

    // The defer profile touches more lines than the large L1D holds (512)
    function int unsigned minimum_missing_loads();
      return (profile == ProfileDefer) ? 640 : 0;
    endfunction

    function category_e pick_category();
      int unsigned total = 0;
      int unsigned draw;
      for (int index = 0; index < NumCategories; index++) begin
        if (sequences[index].allowed(state)) total += knobs.weight_of(category_e'(index));
      end
      if (total == 0) return CatAlu;
      draw = random.below(total);
      for (int index = 0; index < NumCategories; index++) begin
        if (!sequences[index].allowed(state)) continue;
        if (draw < knobs.weight_of(category_e'(index))) return category_e'(index);
        draw -= knobs.weight_of(category_e'(index));
      end
      return CatAlu;
    endfunction

    // Function k calls only functions above k, so the call graph has no cycle
    function void build_functions();
      int unsigned count = knobs.weight[CatCall] > 0 ? knobs.function_count : 0;
      int unsigned cost[$];
      string body[$];
      for (int unsigned index = 0; index < count; index++) cost.push_back(0);
      for (int index = int'(count) - 1; index >= 0; index--) begin
        int unsigned callee = 0;
        bit nested = index + 1 < int'(count) && random.chance(50);
        bit tail = !nested && index + 1 < int'(count) && random.chance(30);
        int unsigned ops = random.range(2, 6);
        body.delete();
        body.push_back("    .balign 2");
        body.push_back($sformatf("gen_function_%0d:", index));
        cost[index] = ops;
        if (nested || tail) callee = random.range(index + 1, int'(count) - 1);
        if (nested) begin
          body.push_back("    addi    sp, sp, -16");
          body.push_back("    sd      ra, 8(sp)");
          body.push_back($sformatf("    call    gen_function_%0d", callee));
          body.push_back("    ld      ra, 8(sp)");
          body.push_back("    addi    sp, sp, 16");
          cost[index] += 5 + cost[callee];
        end
        for (int unsigned op = 0; op < ops; op++) begin
          mln_gen_item item = mln_gen_alu_sequence::make_op(random, state.pool(), state.pool(), state.pool());
          body.push_back(item.render());
        end
        if (tail) begin
          body.push_back($sformatf("    tail    gen_function_%0d", callee));
          cost[index] += 1 + cost[callee];
        end else begin
          body.push_back("    ret");
          cost[index] += 1;
        end
        foreach (body[line]) function_lines.push_back(body[line]);
      end
      foreach (cost[index]) state.function_cost.push_back(cost[index]);
    endfunction

    function void build_setup();
      state.text("mln_resume", "MLN_RESUME_SKIP", 3);
      for (int unsigned index = 0; index < NumPoolRegs; index++) begin
        state.li(PoolRegs[index], random.value());
      end
      state.la(RegLocalBase, "gen_local");
      state.la(RegMissPointer, "gen_miss");
      state.la(RegAmoBase, "gen_amo");
      state.li(RegShuffle, random.next() | 64'h1);
      state.li(RegWindowBase, WindowVa);

      if (knobs.use_delegation) begin
        state.comment("delegation to the S-mode handler");
        state.la(RegScratch0, "gen_supervisor_handler");
        if (knobs.use_vm) begin
          // under translation the handler runs from the alias gigapage, which has no U bit
          state.li(RegScratch1, AliasOffset);
          state.r("add", RegScratch0, RegScratch0, RegScratch1);
        end
        state.csr("csrrw", RegZero, "stvec", RegScratch0);
        state.li(RegScratch0, DelegatedCauses);
        state.csr("csrrw", RegZero, "medeleg", RegScratch0);
      end

      if (knobs.use_vm) build_page_tables();
      if (profile == ProfileFp) build_fp_setup();
      if (profile == ProfileVm) begin
        mln_gen_phase_sequence::switch_to(state, knobs.allow_u && random.chance(30) ? ModeU : ModeS);
      end
    endfunction

    // FS on, flags and rounding mode cleared, and every FP register written, since the core and QEMU may
    // start them differently
    function void build_fp_setup();
      state.comment("FP state");
      state.li(RegScratch0, 64'h2000);
      state.csr("csrrs", RegZero, "mstatus", RegScratch0);
      state.text("fscsr", "zero");
      for (int unsigned index = 0; index < 32; index++) mln_gen_fp::load_register(state, index);
    endfunction

    function void build_page_tables();
      int unsigned leaf = PteV | PteR | PteW | PteX | PteA | PteD;
      state.comment("page tables");
      state.la(RegScratch1, "gen_pt_root");
      state.li(RegScratch0, GigaPte | leaf);
      state.store("sd", RegScratch0, RegScratch1, 16);
      state.store("sd", RegScratch0, RegScratch1, 24);
      state.la(RegScratch0, "gen_pt_level1");
      state.i("srli", RegScratch0, RegScratch0, 12);
      state.i("slli", RegScratch0, RegScratch0, 10);
      state.i("ori", RegScratch0, RegScratch0, PteV);
      state.store("sd", RegScratch0, RegScratch1, 8);
      state.la(RegScratch1, "gen_pt_level1");
      state.la(RegScratch0, "gen_pt_level0");
      state.i("srli", RegScratch0, RegScratch0, 12);
      state.i("slli", RegScratch0, RegScratch0, 10);
      state.i("ori", RegScratch0, RegScratch0, PteV);
      state.store("sd", RegScratch0, RegScratch1, 0);
      for (int unsigned page = 0; page < WindowPages; page++) begin
        state.page_target[page] = int'(page);
        state.page_flags[page] = mln_gen_vm_sequence::random_flags(random);
        state.pte_to_scratch(page);
        state.la(RegScratch1, "gen_pt_level0");
        state.store("sd", RegScratch0, RegScratch1, page * 8);
      end

      // Sv39 with the program's ASID, and SUM so S-mode reaches the user window
      state.la(RegScratch0, "gen_pt_root");
      state.i("srli", RegScratch0, RegScratch0, 12);
      state.li(RegScratch1, (64'd8 << 60) | (64'(knobs.asid) << 44));
      state.r("or", RegScratch0, RegScratch0, RegScratch1);
      state.csr("csrrw", RegZero, "satp", RegScratch0);
      state.bare("sfence.vma");
      state.li(RegScratch0, 64'd1 << 18);
      state.csr("csrrs", RegZero, "mstatus", RegScratch0);
    endfunction

    function void build_finish();
      string bad = state.new_label();
      string good = state.new_label();
      mln_gen_phase_sequence::switch_to(state, ModeM);
      if (profile == ProfileFp) begin
        state.comment("final flags and rounding mode");
        state.text("frcsr", reg_name(state.pool()));
      end
      state.comment("trap counts");
      state.la(RegScratch2, "mln_trap_frame");
      state.text("ld", "t5, MLN_TF_COUNT(t6)");
      state.li(RegScratch0, state.machine_traps);
      state.branch("bne", RegScratch1, RegScratch0, bad);
      state.la(RegScratch2, "gen_supervisor_traps");
      state.load("ld", RegScratch1, RegScratch2, 0);
      state.li(RegScratch0, state.supervisor_traps);
      state.branch("beq", RegScratch1, RegScratch0, good);
      state.label(bad);
      state.text("mln_fail", "0x200", 2);
      state.label(good);
      state.text("mln_pass", "", 3);
    endfunction

    function void write(int file);
      $fdisplay(file, "// Generated program, profile %s, seed %0d", profile_name(profile), seed);
      $fdisplay(file, "// about %0d instructions, %0d traps to M and %0d to S",
                state.dynamic, state.machine_traps, state.supervisor_traps);
      if (profile == ProfileDefer || profile == ProfileSerial || profile == ProfileFp)
        $fdisplay(file, "// %0d loads at the miss pointer, which moves on by the miss stride after each", state.missing_loads);
      $fdisplay(file, "#include \"mln_test.h\"");
      $fdisplay(file, "");
      $fdisplay(file, "    .text");
      $fdisplay(file, "    .globl main");
      $fdisplay(file, "main:");
      foreach (state.items[index]) $fdisplay(file, "%s", state.items[index].render());

      $fdisplay(file, "");
      foreach (function_lines[index]) $fdisplay(file, "%s", function_lines[index]);
      if (knobs.use_delegation) write_supervisor_handler(file);
      write_data(file);
    endfunction

    // Skips the trapping instruction like the default M-mode handler, and counts
    function void write_supervisor_handler(int file);
      $fdisplay(file, "");
      $fdisplay(file, "    .balign 4");
      $fdisplay(file, "gen_supervisor_handler:");
      $fdisplay(file, "    csrr    t4, sepc");
      $fdisplay(file, "    lhu     t5, 0(t4)");
      $fdisplay(file, "    andi    t5, t5, 3");
      $fdisplay(file, "    addi    t4, t4, 2");
      $fdisplay(file, "    xori    t5, t5, 3");
      $fdisplay(file, "    bnez    t5, 1f");
      $fdisplay(file, "    addi    t4, t4, 2");
      $fdisplay(file, "1:");
      $fdisplay(file, "    csrw    sepc, t4");
      $fdisplay(file, "    la      t5, gen_supervisor_traps");
      $fdisplay(file, "    ld      t6, 0(t5)");
      $fdisplay(file, "    addi    t6, t6, 1");
      $fdisplay(file, "    sd      t6, 0(t5)");
      $fdisplay(file, "    sret");
    endfunction

    function void write_data(int file);
      $fdisplay(file, "");
      $fdisplay(file, "    .data");
      $fdisplay(file, "    .balign 64");
      $fdisplay(file, "gen_local:");
      foreach (local_data[index]) $fdisplay(file, "    .dword  0x%016h", local_data[index]);
      $fdisplay(file, "    .balign 64");
      $fdisplay(file, "gen_amo:");
      foreach (amo_data[index]) $fdisplay(file, "    .dword  0x%016h", amo_data[index]);

      // FP loads at the miss pointer read FP values, so the miss region of the FP profile is data
      if (profile == ProfileFp) begin
        mln_gen_fp_knobs fp_knobs = mln_gen_fp::knobs_of(state);
        $fdisplay(file, "    .balign 64");
        $fdisplay(file, "gen_miss:");
        for (int unsigned index = 0; index < knobs.miss_footprint_kib * 128; index++) begin
          $fdisplay(file, "    .dword  0x%016h", mln_gen_fp::memory_value(random, fp_knobs));
        end
      end

      $fdisplay(file, "");
      $fdisplay(file, "    .bss");
      $fdisplay(file, "    .balign 8");
      $fdisplay(file, "gen_supervisor_traps:");
      $fdisplay(file, "    .skip   8");
      $fdisplay(file, "    .balign 4096");
      $fdisplay(file, "gen_pt_root:");
      $fdisplay(file, "    .skip   4096");
      $fdisplay(file, "gen_pt_level1:");
      $fdisplay(file, "    .skip   4096");
      $fdisplay(file, "gen_pt_level0:");
      $fdisplay(file, "    .skip   4096");
      $fdisplay(file, "gen_window:");
      $fdisplay(file, "    .skip   %0d", WindowPages * 4096);
      if (profile != ProfileFp) begin
        $fdisplay(file, "gen_miss:");
        $fdisplay(file, "    .skip   %0d", knobs.miss_footprint_kib * 1024);
      end
    endfunction
  endclass

endpackage
