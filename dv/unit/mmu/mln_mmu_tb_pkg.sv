// Reference models for the MMU and PMP testbenches

package mln_mmu_tb_pkg;

  import mln_pkg::*;

  // ---------------------------------------------------------------------------
  // PMP, one byte at a time
  // ---------------------------------------------------------------------------

  function automatic bit pmp_entry_matches_byte(pmp_state_t state, int entry,
                                                longint unsigned byte_addr);
    longint unsigned base;
    longint unsigned top;
    longint unsigned region_size;
    longint unsigned word;
    int trailing_ones;
    word = longint'(state.addr[entry]);
    case (state.cfg[entry].mode)
      PmpTor: begin
        base = (entry == 0) ? 0 : longint'(state.addr[entry-1]) << 2;
        top  = word << 2;
        return byte_addr >= base && byte_addr < top;
      end
      PmpNa4: begin
        return (byte_addr >> 2) == word;
      end
      PmpNapot: begin
        trailing_ones = 0;
        while (trailing_ones < PaWidth - 2 && word[trailing_ones]) trailing_ones++;
        region_size = 64'd8 << trailing_ones;
        base = (word << 2) & ~(region_size - 1);
        return byte_addr >= base && byte_addr < base + region_size;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit pmp_model_allow(pmp_state_t state, longint unsigned start, int size,
                                         access_e kind, priv_e level, output bit partial);
    partial = 1'b0;
    for (int entry = 0; entry < NumPmpEntries; entry++) begin
      int matched = 0;
      bit permitted;
      for (int b = 0; b < size; b++) begin
        if (pmp_entry_matches_byte(state, entry, start + longint'(b))) matched++;
      end
      if (matched == 0) continue;
      if (matched != size) begin
        partial = 1'b1;
        return 1'b0;
      end
      if (level == PrivM && !state.cfg[entry].lock) return 1'b1;
      case (kind)
        AccessRead: permitted = state.cfg[entry].read;
        AccessWrite: permitted = state.cfg[entry].write;
        default: permitted = state.cfg[entry].execute;
      endcase
      return permitted;
    end
    return level == PrivM;
  endfunction

  // ---------------------------------------------------------------------------
  // Physical memory holding the page tables
  // ---------------------------------------------------------------------------

  class page_memory;
    bit [63:0] words[longint unsigned];
    longint unsigned error_base;
    longint unsigned error_limit;

    function bit [63:0] read(longint unsigned paddr);
      return words.exists(paddr >> 3) ? words[paddr>>3] : 64'd0;
    endfunction

    function void write(longint unsigned paddr, bit [63:0] data);
      words[paddr>>3] = data;
    endfunction

    function bit is_error(longint unsigned paddr);
      return paddr >= error_base && paddr < error_limit;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Sv39 translation, following the privileged specification step by step
  // ---------------------------------------------------------------------------

  typedef enum int {
    ReasonOk,
    ReasonBare,
    ReasonBareTooWide,
    ReasonNonCanonical,
    ReasonTableTooWide,
    ReasonPmp,
    ReasonBusError,
    ReasonInvalid,
    ReasonWriteOnly,
    ReasonReservedBits,
    ReasonLevel0Pointer,
    ReasonPointerBits,
    ReasonPermission,
    ReasonMisaligned,
    ReasonLeafTooWide,
    NumReasons
  } reason_e;

  typedef struct {
    reason_e         reason;
    bit              page_fault;
    bit              access_fault;
    bit              ad_needed;
    longint unsigned paddr;
    int              level;
    bit [63:0]       pte;
    longint unsigned pte_addr;
    bit              global_page;
  } model_result_t;

  localparam longint unsigned PhysicalLimit = 64'd1 << PaWidth;

  class sv39_model;
    page_memory memory;
    pmp_state_t pmp;

    function new(page_memory memory);
      this.memory = memory;
    endfunction

    function model_result_t translate(longint unsigned vaddr, access_e access, priv_e priv, bit sum,
                                      bit mxr, satp_t satp);
      model_result_t result;
      longint unsigned table_base;
      longint unsigned top_bits;
      longint unsigned ppn;
      bit [63:0] pte;
      bit partial;
      bit allowed;
      bit global_path;
      int level;

      result = '{reason: ReasonOk, level: 0, default: 0};

      if (satp.mode != SatpSv39 || priv == PrivM) begin
        result.paddr = vaddr & (PhysicalLimit - 1);
        result.access_fault = (vaddr >> PaWidth) != 0;
        result.reason = result.access_fault ? ReasonBareTooWide : ReasonBare;
        return result;
      end

      top_bits = vaddr >> (VaWidth - 1);
      if (top_bits != 0 && top_bits != (64'd1 << (XLen - VaWidth + 1)) - 1) begin
        result.page_fault = 1;
        result.reason = ReasonNonCanonical;
        return result;
      end

      table_base = longint'(satp.ppn) << PageOffsetWidth;
      global_path = 0;
      level = 2;
      forever begin
        longint unsigned index;
        longint unsigned pte_addr;
        index = (vaddr >> (PageOffsetWidth + 9 * level)) & 64'h1ff;
        pte_addr = table_base + index * 8;
        result.pte_addr = pte_addr;
        if (pte_addr >= PhysicalLimit) begin
          result.access_fault = 1;
          result.reason = ReasonTableTooWide;
          return result;
        end
        if (!pmp_model_allow(pmp, pte_addr, 8, AccessRead, PrivS, partial)) begin
          result.access_fault = 1;
          result.reason = ReasonPmp;
          return result;
        end
        if (memory.is_error(pte_addr)) begin
          result.access_fault = 1;
          result.reason = ReasonBusError;
          return result;
        end
        pte = memory.read(pte_addr);
        result.pte = pte;
        if (!pte[0]) begin
          result.page_fault = 1;
          result.reason = ReasonInvalid;
          return result;
        end
        if (!pte[1] && pte[2]) begin
          result.page_fault = 1;
          result.reason = ReasonWriteOnly;
          return result;
        end
        if (pte[63:54] != 0) begin
          result.page_fault = 1;
          result.reason = ReasonReservedBits;
          return result;
        end
        if (pte[1] || pte[3]) break;
        if (level == 0) begin
          result.page_fault = 1;
          result.reason = ReasonLevel0Pointer;
          return result;
        end
        if (pte[7] || pte[6] || pte[4]) begin
          result.page_fault = 1;
          result.reason = ReasonPointerBits;
          return result;
        end
        global_path |= pte[5];
        table_base = longint'(pte[53:10]) << PageOffsetWidth;
        level--;
      end

      // Leaf
      result.level = level;
      result.global_page = global_path || pte[5];
      case (access)
        AccessRead: allowed = pte[1] || (mxr && pte[3]);
        AccessWrite: allowed = pte[2];
        default: allowed = pte[3];
      endcase
      if (priv == PrivU && !pte[4]) allowed = 0;
      if (priv == PrivS && pte[4] && (!sum || access == AccessExecute)) allowed = 0;
      if (!allowed) begin
        result.page_fault = 1;
        result.reason = ReasonPermission;
        return result;
      end
      ppn = longint'(pte[53:10]);
      if (level > 0 && (ppn & ((64'd1 << (9 * level)) - 1)) != 0) begin
        result.page_fault = 1;
        result.reason = ReasonMisaligned;
        return result;
      end
      if ((ppn >> PpnWidth) != 0) begin
        result.access_fault = 1;
        result.reason = ReasonLeafTooWide;
        return result;
      end
      result.ad_needed = !pte[6] || (access == AccessWrite && !pte[7]);
      result.paddr = (ppn << PageOffsetWidth) |
          (vaddr & ((64'd1 << (PageOffsetWidth + 9 * level)) - 1));
      return result;
    endfunction
  endclass

endpackage
