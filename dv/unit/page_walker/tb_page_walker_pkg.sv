// Page-walker testbench: memory, table builders and reference walks

package tb_page_walker_pkg;
  import cpt_pkg::*;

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

  // G-stage tables: a 16 KiB root of four aligned pages, and an 11-bit index
  // at the top level (GPA[49:39])
  function automatic bit [43:0] new_g_root();
    next_table_ppn = (next_table_ppn + 3) & ~64'd3;
    next_table_ppn += 4;
    return 44'(next_table_ppn - 4);
  endfunction

  function automatic int g_index(input bit [37:0] gpa_page, input int level);
    return (level == 3) ? int'(gpa_page[37:27]) : int'(gpa_page[level*9+:9]);
  endfunction

  function automatic void g_map(input bit [43:0] root, input bit [37:0] gpa_page,
                                input int leaf_level, input bit [63:0] leaf);
    bit [43:0] table_ppn = root;
    for (int i = 3; i > leaf_level; i--) begin
      longint unsigned addr = (longint'(table_ppn) << 12) + 8 * g_index(gpa_page, i);
      bit [63:0] pte = mem_read(addr);
      if (!pte[FLAG_V] || pte[FLAG_R] || pte[FLAG_X] || pte[FLAG_A] || pte[FLAG_D] || pte[FLAG_U] ||
          pte[63:54] != 0) begin
        pte = make_pte(new_table(), 8'(1 << FLAG_V));
        mem_write(addr, pte);
      end
      table_ppn = pte_ppn(pte);
    end
    mem_write((longint'(table_ppn) << 12) + 8 * g_index(gpa_page, leaf_level), leaf);
  endfunction

  // Host address of the G-stage PTE read at a level, or 0 off valid pointers
  function automatic longint unsigned g_pte_addr_at(input bit [43:0] root,
                                                    input bit [37:0] gpa_page, input int level);
    bit [43:0] table_ppn = root;
    for (int i = 3; i > level; i--) begin
      bit [63:0] pte = mem_read((longint'(table_ppn) << 12) + 8 * g_index(gpa_page, i));
      if (!pte[FLAG_V] || pte[FLAG_R] || pte[FLAG_X]) return 0;
      table_ppn = pte_ppn(pte);
    end
    return (longint'(table_ppn) << 12) + 8 * g_index(gpa_page, level);
  endfunction

  // Guest page tables live at guest physical pages that the testbench maps
  // through the G stage with 4 KiB leaves, and it writes them through its own
  // record of that mapping
  bit [43:0] guest_host[bit [37:0]];

  function automatic void guest_table_at(input bit [43:0] g_root, input bit [37:0] gpa_page);
    bit [43:0] host = new_table();
    guest_host[gpa_page] = host;
    g_map(g_root, gpa_page, 0, make_pte(host, 8'hd7));
  endfunction

  function automatic longint unsigned guest_addr_to_host(input longint unsigned gpa);
    return (longint'(guest_host[38'(gpa>>12)]) << 12) | (gpa & 64'hfff);
  endfunction

  // VS tables of one page, new ones taken from next_gpa. A page whose tables
  // come from a guest region of its own can have faults put on their G-stage
  // paths without touching other pages. gpa_of returns the GPA of the VS PTE
  // read at each level.
  function automatic void vs_map(input bit [43:0] g_root, input bit [37:0] vs_root,
                                 input bit [35:0] vpn, input int leaf_level, input bit [63:0] leaf,
                                 inout bit [37:0] next_gpa, output longint unsigned gpa_of[4]);
    bit [37:0] table_gpa = vs_root;
    for (int i = 3; i >= 0; i--) gpa_of[i] = 0;
    for (int i = 3; i > leaf_level; i--) begin
      longint unsigned gpa = (longint'(table_gpa) << 12) + 8 * vpn_part(vpn, i);
      bit [63:0] pte = mem_read(guest_addr_to_host(gpa));
      gpa_of[i] = gpa;
      if (!pte[FLAG_V] || pte[FLAG_R] || pte[FLAG_X] || pte[FLAG_A] || pte[FLAG_D] || pte[FLAG_U] ||
          pte[63:54] != 0 || !guest_host.exists(
              38'(pte_ppn(pte))
          )) begin
        guest_table_at(g_root, next_gpa);
        pte = make_pte(44'(next_gpa), 8'(1 << FLAG_V));
        mem_write(guest_addr_to_host(gpa), pte);
        next_gpa++;
      end
      table_gpa = 38'(pte_ppn(pte));
    end
    gpa_of[leaf_level] = (longint'(table_gpa) << 12) + 8 * vpn_part(vpn, leaf_level);
    mem_write(guest_addr_to_host(gpa_of[leaf_level]), leaf);
  endfunction

  // Reference outcome of a walk in any regime, before the access checks
  typedef struct {
    result_e   fault_early;
    result_e   fault_late;
    bit [43:0] ppn;
    int        size;
    bit [6:0]  perm_s1;
    bit [6:0]  perm_g;
    bit [37:0] gpa_page;
    bit        implicit_access;
    int        s1_level;
    int        g_level;
    int        reads;
    bit        fill;
  } ref_full_t;

  // Access-independent PTE faults of the RISC-V privileged specification,
  // the same at both stages
  function automatic bit pte_bad(input bit [63:0] pte, input int level);
    bit is_leaf = pte[FLAG_R] || pte[FLAG_X];
    if (!pte[FLAG_V] || (!pte[FLAG_R] && pte[FLAG_W]) || pte[63:54] != 0) return 1;
    if (!is_leaf) return level == 0 || pte[FLAG_D] || pte[FLAG_A] || pte[FLAG_U];
    return (pte_ppn(pte) & ((44'd1 << (9 * level)) - 1)) != 0;
  endfunction

  typedef enum int {
    G_OK,
    G_GUEST_PAGE_FAULT,
    G_ACCESS_FAULT
  } g_kind_e;

  // G-stage translation of one guest physical address (Hypervisor Extension,
  // two-stage address translation): GPA bits 63:50 must be zero, the root is
  // 16 KiB at hgatp.PPN with its two low bits ignored
  function automatic g_kind_e ref_g(input bit [43:0] root, input longint unsigned gpa,
                                    inout int reads, output bit [63:0] leaf, output int level,
                                    output bit [43:0] host_ppn);
    bit [43:0] table_ppn = root & ~44'd3;
    bit [37:0] gpa_page = 38'(gpa >> 12);
    leaf = 0;
    level = 0;
    host_ppn = 0;
    if ((gpa >> 50) != 0) return G_GUEST_PAGE_FAULT;
    for (int i = 3; i >= 0; i--) begin
      longint unsigned addr = (longint'(table_ppn) << 12) + 8 * g_index(gpa_page, i);
      bit [63:0] pte;
      reads++;
      if (mem_error(addr)) return G_ACCESS_FAULT;
      pte = mem_read(addr);
      if (pte_bad(pte, i)) return G_GUEST_PAGE_FAULT;
      if (pte[FLAG_R] || pte[FLAG_X]) begin
        bit [43:0] low = (44'd1 << (9 * i)) - 1;
        leaf = pte;
        level = i;
        host_ppn = (pte_ppn(pte) & ~low) | (44'(gpa_page) & low);
        return G_OK;
      end
      table_ppn = pte_ppn(pte);
    end
    return G_GUEST_PAGE_FAULT;
  endfunction

  function automatic int cap_size(input int level);
    return (level > 2) ? 2 : level;
  endfunction

  // Walk of one miss. S and VS use ref_sv48. VS+G translates every VS table
  // address as an implicit read, which needs R, A and U at the G leaf, then
  // the final GPA, whose faults rank below the stage-1 check.
  function automatic ref_full_t ref_walk(input xlate_e xlate, input bit [37:0] page,
                                         input bit [43:0] s1_root, input bit [43:0] g_root);
    ref_full_t r;
    bit [63:0] g_leaf;
    bit [43:0] host_ppn;
    g_kind_e kind;
    r = '{
        fault_early: RESULT_OK,
        fault_late: RESULT_OK,
        ppn: 0,
        size: 0,
        perm_s1: 0,
        perm_g: 0,
        gpa_page: 0,
        implicit_access: 0,
        s1_level: 0,
        g_level: 0,
        reads: 0,
        fill: 0
    };
    if (xlate inside {XLATE_S, XLATE_VS}) begin
      ref_walk_t w = ref_sv48(s1_root, page[35:0]);
      r.reads = w.reads;
      if (w.kind == REF_PAGE_FAULT) r.fault_early = RESULT_PAGE_FAULT;
      if (w.kind == REF_ACCESS_FAULT) r.fault_early = RESULT_ACCESS_FAULT;
      if (w.kind != REF_OK) return r;
      r.ppn = w.ppn;
      r.s1_level = w.level;
      r.size = cap_size(w.level);
      r.perm_s1 = w.leaf[7:1];
      r.fill = w.leaf[FLAG_A];
      return r;
    end

    if (xlate == XLATE_G) begin
      kind = ref_g(g_root, longint'(page) << 12, r.reads, g_leaf, r.g_level, host_ppn);
      r.gpa_page = page;
      if (kind == G_GUEST_PAGE_FAULT) r.fault_early = RESULT_GUEST_PAGE_FAULT;
      if (kind == G_ACCESS_FAULT) r.fault_early = RESULT_ACCESS_FAULT;
      if (kind != G_OK) return r;
      r.ppn = host_ppn;
      r.size = cap_size(r.g_level);
      r.perm_g = g_leaf[7:1];
      r.fill = g_leaf[FLAG_A];
      return r;
    end

    // VS+G
    begin
      longint unsigned a = longint'(s1_root) << 12;
      bit [63:0] pte;
      int i = 3;
      bit [43:0] low;
      bit [43:0] final_gpa;
      forever begin
        longint unsigned gpa = a + 8 * vpn_part(page[35:0], i);
        longint unsigned host;
        int g_level;
        kind = ref_g(g_root, gpa, r.reads, g_leaf, g_level, host_ppn);
        if (kind == G_OK && !(g_leaf[FLAG_R] && g_leaf[FLAG_A] && g_leaf[FLAG_U])) begin
          kind = G_GUEST_PAGE_FAULT;
        end
        if (kind == G_GUEST_PAGE_FAULT) begin
          r.fault_early = RESULT_GUEST_PAGE_FAULT;
          r.gpa_page = 38'(gpa >> 12);
          r.implicit_access = 1;
          return r;
        end
        if (kind == G_ACCESS_FAULT) begin
          r.fault_early = RESULT_ACCESS_FAULT;
          return r;
        end
        host = (longint'(host_ppn) << 12) | (gpa & 64'hfff);
        r.reads++;
        if (mem_error(host)) begin
          r.fault_early = RESULT_ACCESS_FAULT;
          return r;
        end
        pte = mem_read(host);
        if (pte_bad(pte, i)) begin
          r.fault_early = RESULT_PAGE_FAULT;
          return r;
        end
        if (pte[FLAG_R] || pte[FLAG_X]) break;
        i--;
        a = longint'(pte_ppn(pte)) << 12;
      end
      r.s1_level = i;
      r.perm_s1 = pte[7:1];
      low = (44'd1 << (9 * i)) - 1;
      final_gpa = (pte_ppn(pte) & ~low) | (44'(page) & low);
      r.gpa_page = final_gpa[37:0];
      kind = ref_g(g_root, longint'(final_gpa) << 12, r.reads, g_leaf, r.g_level, host_ppn);
      if (kind == G_GUEST_PAGE_FAULT) r.fault_late = RESULT_GUEST_PAGE_FAULT;
      if (kind == G_ACCESS_FAULT) r.fault_late = RESULT_ACCESS_FAULT;
      if (kind != G_OK) return r;
      r.ppn = host_ppn;
      r.size = (cap_size(r.g_level) < cap_size(i)) ? cap_size(r.g_level) : cap_size(i);
      r.perm_g = g_leaf[7:1];
      r.fill = pte[FLAG_A] && g_leaf[FLAG_A];
      return r;
    end
  endfunction

endpackage
