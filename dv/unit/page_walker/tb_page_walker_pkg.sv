// Page-walker testbench: memory, table builder and reference Sv48 walk

package tb_page_walker_pkg;

  // Random numbers (xorshift64*), the same stream in every simulator
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'h2545_f491_4f6c_dd1d);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Sparse physical memory of 8-byte words, and addresses that answer SLVERR
  bit [63:0] memory[longint unsigned];
  bit error_word[longint unsigned];

  function automatic bit [63:0] mem_read(input longint unsigned addr);
    longint unsigned word = addr >> 3;
    return memory.exists(word) ? memory[word] : 64'd0;
  endfunction

  function automatic void mem_write(input longint unsigned addr, input bit [63:0] data);
    memory[addr>>3] = data;
  endfunction

  function automatic bit mem_error(input longint unsigned addr);
    return error_word.exists(addr >> 3);
  endfunction

  // PTE fields, in the bit positions of the Sv48 PTE format
  localparam int FLAG_V = 0;
  localparam int FLAG_R = 1;
  localparam int FLAG_W = 2;
  localparam int FLAG_X = 3;
  localparam int FLAG_U = 4;
  localparam int FLAG_G = 5;
  localparam int FLAG_A = 6;
  localparam int FLAG_D = 7;
  localparam int PPN_LSB = 10;

  function automatic bit [63:0] make_pte(input bit [43:0] ppn, input bit [7:0] flags);
    return (64'(ppn) << PPN_LSB) | 64'(flags);
  endfunction

  function automatic bit [43:0] pte_ppn(input bit [63:0] pte);
    return pte[53:10];
  endfunction

  function automatic bit [8:0] vpn_part(input bit [35:0] vpn, input int level);
    return vpn[level*9+:9];
  endfunction

  // Table pages are handed out from a pool above 16 GiB
  longint unsigned next_table_ppn = 64'h40_0000;

  function automatic bit [43:0] new_table();
    bit [43:0] ppn = 44'(next_table_ppn);
    next_table_ppn++;
    return ppn;
  endfunction

  // Address of the PTE that a walk for vpn reads at the given level, following
  // pointers from root; returns 0 when the path leaves valid pointers first
  function automatic longint unsigned pte_addr_at(input bit [43:0] root, input bit [35:0] vpn,
                                                  input int level);
    bit [43:0] table_ppn = root;
    for (int i = 3; i > level; i--) begin
      bit [63:0] pte = mem_read((longint'(table_ppn) << 12) + 8 * vpn_part(vpn, i));
      if (!pte[FLAG_V] || pte[FLAG_R] || pte[FLAG_X]) return 0;
      table_ppn = pte_ppn(pte);
    end
    return (longint'(table_ppn) << 12) + 8 * vpn_part(vpn, level);
  endfunction

  // Writes pointers from root down to leaf_level, making tables where the path
  // has none, and puts leaf at leaf_level
  function automatic void map_page(input bit [43:0] root, input bit [35:0] vpn,
                                   input int leaf_level, input bit [63:0] leaf);
    bit [43:0] table_ppn = root;
    for (int i = 3; i > leaf_level; i--) begin
      longint unsigned addr = (longint'(table_ppn) << 12) + 8 * vpn_part(vpn, i);
      bit [63:0] pte = mem_read(addr);
      if (!pte[FLAG_V] || pte[FLAG_R] || pte[FLAG_X] || pte[FLAG_A] || pte[FLAG_D] || pte[FLAG_U] ||
          pte[63:54] != 0) begin
        pte = make_pte(new_table(), 8'(1 << FLAG_V));
        mem_write(addr, pte);
      end
      table_ppn = pte_ppn(pte);
    end
    mem_write((longint'(table_ppn) << 12) + 8 * vpn_part(vpn, leaf_level), leaf);
  endfunction

  // Reference walk outcome
  typedef enum int {
    REF_OK,
    REF_PAGE_FAULT,
    REF_ACCESS_FAULT
  } ref_kind_e;

  typedef struct {
    ref_kind_e kind;
    int        level;
    int        reads;
    bit [63:0] leaf;
    bit [43:0] ppn;
  } ref_walk_t;

  // The virtual-address translation process of the RISC-V privileged
  // specification (Supervisor-Level ISA), with LEVELS = 4 and PTESIZE = 8.
  // Steps 1 to 6 and the final PPN of step 9; the permission steps are the
  // front end's. Reserved bits: 63:54 (N and PBMT are not implemented), and
  // D, A and U of a non-leaf PTE.
  function automatic ref_walk_t ref_sv48(input bit [43:0] root, input bit [35:0] vpn);
    ref_walk_t result;
    longint unsigned a = longint'(root) << 12;
    int i = 3;
    bit [63:0] pte;
    result = '{kind: REF_OK, level: 0, reads: 0, leaf: 0, ppn: 0};
    forever begin
      longint unsigned addr = a + 8 * vpn_part(vpn, i);
      bit is_leaf;
      result.reads++;
      if (mem_error(addr)) begin
        result.kind = REF_ACCESS_FAULT;
        return result;
      end
      pte = mem_read(addr);
      is_leaf = pte[FLAG_R] || pte[FLAG_X];
      if (!pte[FLAG_V] || (!pte[FLAG_R] && pte[FLAG_W]) || pte[63:54] != 0 ||
          (!is_leaf && (pte[FLAG_D] || pte[FLAG_A] || pte[FLAG_U]))) begin
        result.kind = REF_PAGE_FAULT;
        return result;
      end
      if (is_leaf) break;
      i--;
      if (i < 0) begin
        result.kind = REF_PAGE_FAULT;
        return result;
      end
      a = longint'(pte_ppn(pte)) << 12;
    end
    // Step 6: misaligned superpage
    if (i > 0) begin
      bit [43:0] low_mask = (44'd1 << (9 * i)) - 1;
      if ((pte_ppn(pte) & low_mask) != 0) begin
        result.kind = REF_PAGE_FAULT;
        return result;
      end
    end
    result.level = i;
    result.leaf  = pte;
    // pa.ppn[i-1:0] = va.vpn[i-1:0], pa.ppn[LEVELS-1:i] = pte.ppn[LEVELS-1:i]
    result.ppn   = pte_ppn(pte);
    for (int k = 0; k < i; k++) result.ppn[k*9+:9] = vpn_part(vpn, k);
    return result;
  endfunction

endpackage
