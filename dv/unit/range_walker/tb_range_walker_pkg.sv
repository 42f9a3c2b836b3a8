// Range-walker testbench: memory, range-table builder and reference search

package tb_range_walker_pkg;

  localparam longint unsigned PN_LIMIT = 64'h40_0000_0000;  // 2^38 pages
  localparam longint unsigned VPN_LIMIT = 64'h10_0000_0000;  // 2^36 pages
  localparam longint unsigned PPN_MASK = 64'hFFF_FFFF_FFFF;  // 44 bits
  localparam int DEPTH_MAX = 8;

  // Random numbers (xorshift64*), the same stream in every simulator
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'hbf58_476d_1ce4_e5b9);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // Inclusive bounds
  function automatic longint unsigned rand_range(input longint unsigned low,
                                                 input longint unsigned high);
    return low + rand64() % (high - low + 1);
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Sparse memory of 8-byte words, and words that answer with an error
  bit [63:0] memory[longint unsigned];
  bit error_word[longint unsigned];

  function automatic bit [63:0] mem_read(input longint unsigned addr);
    return memory.exists(addr >> 3) ? memory[addr>>3] : 64'd0;
  endfunction

  function automatic void mem_write(input longint unsigned addr, input bit [63:0] data);
    memory[addr>>3] = data;
  endfunction

  function automatic bit mem_error(input longint unsigned addr);
    return error_word.exists(addr >> 3);
  endfunction

  function automatic void mem_clear();
    memory.delete();
    error_word.delete();
  endfunction

  // Range bursts seen on AR, and reads still owed by the memory
  longint unsigned burst_log[$];
  int unsigned link_pending = 0;

  // Descriptors
  typedef struct packed {
    bit [37:0] base;
    bit [37:0] limit;
    bit [43:0] offset;
    bit [6:0]  perm;
  } desc_t;

  function automatic bit [63:0] attr_word(input desc_t desc);
    return {1'b0, desc.perm, 12'd0, desc.offset};
  endfunction

  int unsigned access_percent = 85;

  function automatic desc_t random_desc(input longint unsigned base, input longint unsigned limit);
    desc_t desc;
    desc.base   = 38'(base);
    desc.limit  = 38'(limit);
    desc.offset = 44'(rand64());
    desc.perm   = 7'(rand64());
    // Mostly ranges that can be accessed, A and U set
    if (chance(access_percent)) desc.perm = desc.perm | 7'b010_1000;
    return desc;
  endfunction

  // n sorted descriptors in [low, high), each inside its own slot
  function automatic void make_descs(output desc_t descs[$], input int n,
                                     input longint unsigned low, input longint unsigned high);
    longint unsigned slot = (high - low) / longint'(n);
    descs.delete();
    for (int i = 0; i < n; i++) begin
      longint unsigned slot_low = low + longint'(i) * slot;
      longint unsigned base;
      longint unsigned length;
      base = slot_low + (chance(20) ? 0 : rand_range(0, slot / 2));
      case (rand_below(
          4
      ))
        0: length = 1;
        1: length = rand_range(1, 16);
        default: length = rand_range(1, slot / 2);
      endcase
      if (chance(15)) length = slot_low + slot - base;  // touches the next slot
      descs.push_back(random_desc(base, base + length - 1));
    end
  endfunction

  // Node placement. Host tables take addresses from a pool. Guest tables take
  // GPAs from node windows, each mapped to host memory by one G descriptor;
  // a node placed in the hole has no G descriptor and is never written.
  typedef struct {
    longint unsigned gpa_page;
    longint unsigned hpa_page;
    int unsigned used;
  } window_t;

  longint unsigned host_next;
  window_t node_windows[$];
  bit guest_nodes = 0;
  int unsigned hole_percent = 0;
  longint unsigned hole_gpa_page;
  int unsigned hole_used;
  int unsigned garbage_percent = 5;

  function automatic void place_reset();
    host_next = 64'h1_0000_0000 + (rand64() % 64'h1000) * 64;
    node_windows.delete();
    guest_nodes = 0;
    hole_percent = 0;
    hole_used = 0;
    built_nodes.delete();
  endfunction

  // Returns the table address and the host address the node is written at
  function automatic void place_node(output longint unsigned table_addr,
                                     output longint unsigned host_addr, output bit writable);
    writable = 1;
    if (!guest_nodes) begin
      table_addr = host_next;
      host_next += 64;
      host_addr = table_addr;
    end else if (chance(hole_percent)) begin
      table_addr = (hole_gpa_page << 12) + 64 * longint'(hole_used % 64);
      hole_used++;
      host_addr = 0;
      writable  = 0;
    end else begin
      int w = rand_below(node_windows.size());
      longint unsigned gpa = (node_windows[w].gpa_page << 12) + 64 * longint'(node_windows[w].used);
      node_windows[w].used++;
      table_addr = gpa;
      host_addr = ((((gpa >> 12) - node_windows[w].gpa_page + node_windows[w].hpa_page) & PPN_MASK)
                   << 12) | (gpa & 64'hFC0);
    end
  endfunction

  function automatic void write_node(input longint unsigned host_addr, input bit [63:0] words[8],
                                     input bit writable);
    if (!writable) return;
    for (int i = 0; i < 8; i++) mem_write(host_addr + 64'(8 * i), words[i]);
  endfunction

  // Tree building, bottom up with every leaf at the same depth. A level of m
  // nodes with r levels above it can be grouped into m' parents of two to
  // four children with m' between 2^(r-1) and 4^(r-1).
  typedef struct {
    longint unsigned addr;
    int first;
    int last;
  } built_t;

  longint unsigned built_nodes[$];  // host addresses of every node written

  function automatic longint unsigned pow_of(input int base, input int exponent);
    longint unsigned value = 1;
    for (int i = 0; i < exponent; i++) value *= longint'(base);
    return value;
  endfunction

  // Leaf count that a tree of the given depth can be built on
  function automatic bit depth_fits(input int n, input int depth);
    longint unsigned low_leaves = (depth == 1) ? 1 : pow_of(2, depth - 1);
    longint unsigned high_leaves = (depth == 1) ? 1 : pow_of(4, depth - 1);
    return !(longint'(n) < low_leaves || longint'((n + 1) / 2) > high_leaves);
  endfunction

  function automatic int descs_for_depth(input int depth);
    longint unsigned leaves;
    if (depth == 1) return 1 + rand_below(2);
    leaves = pow_of(2, depth - 1) + rand_range(0, (depth > 5) ? 8 : pow_of(2, depth - 1));
    return int'(leaves) + rand_below(int'(leaves) + 1);
  endfunction

  function automatic int random_depth_for(input int n);
    int fits[$];
    for (int depth = 1; depth <= DEPTH_MAX + 1; depth++)
    if (depth_fits(n, depth)) fits.push_back(depth);
    return fits[rand_below(fits.size())];
  endfunction

  function automatic bit [63:0] garbage(input bit [63:0] word);
    return chance(garbage_percent) ? rand64() : word;
  endfunction

  function automatic longint unsigned build_tree(input desc_t descs[$], input int depth);
    built_t level[$];
    built_t next[$];
    int n = descs.size();
    int leaves;
    int position = 0;

    // Leaves of one or two descriptors
    if (depth == 1) begin
      leaves = 1;
    end else begin
      longint unsigned low = pow_of(2, depth - 1);
      longint unsigned high = pow_of(4, depth - 1);
      longint unsigned need = longint'((n + 1) / 2);
      if (need > low) low = need;
      if (longint'(n) < high) high = longint'(n);
      leaves = int'(rand_range(low, high));
    end
    for (int leaf = 0; leaf < leaves; leaf++) begin
      int left = n - position;
      int later = leaves - leaf - 1;
      int count = 1 + rand_below(2);
      bit [63:0] words[8];
      built_t node;
      longint unsigned host_addr;
      bit writable;
      if (left - count < later) count = 1;
      if (left - count > 2 * later) count = 2;
      words[0] = {60'd0, 2'(count), 1'b1, 1'b1};
      for (int d = 0; d < 2; d++) begin
        if (d < count) begin
          words[1+3*d] = 64'(descs[position+d].base);
          words[2+3*d] = 64'(descs[position+d].limit);
          words[3+3*d] = attr_word(descs[position+d]);
        end else begin
          words[1+3*d] = garbage(0);
          words[2+3*d] = garbage(0);
          words[3+3*d] = garbage(0);
        end
      end
      words[7]   = garbage(0);
      node.first = position;
      node.last  = position + count - 1;
      position += count;
      place_node(node.addr, host_addr, writable);
      write_node(host_addr, words, writable);
      built_nodes.push_back(host_addr);
      level.push_back(node);
    end

    // Internal levels
    for (int above = depth - 1; above >= 1; above--) begin
      int m = level.size();
      longint unsigned low = longint'((m + 3) / 4);
      longint unsigned high = longint'(m / 2);
      int parents;
      int taken = 0;
      if (pow_of(2, above - 1) > low) low = pow_of(2, above - 1);
      if (pow_of(4, above - 1) < high) high = pow_of(4, above - 1);
      parents = int'(rand_range(low, high));
      next.delete();
      for (int p = 0; p < parents; p++) begin
        int left = m - taken;
        int later = parents - p - 1;
        int children = 2 + rand_below(3);
        bit [63:0] words[8];
        built_t node;
        longint unsigned host_addr;
        bit writable;
        if (left - children < 2 * later) children = left - 2 * later;
        if (left - children > 4 * later) children = left - 4 * later;
        words[0] = {60'd0, 2'(children - 1), 1'b0, 1'b1};
        for (int k = 0; k < 3; k++) begin
          if (k < children - 1) begin
            longint unsigned key_low = longint'(descs[level[taken+k].last].limit) + 1;
            longint unsigned key_high = longint'(descs[level[taken+k+1].first].base);
            words[1+k] = chance(30) ? key_high : rand_range(key_low, key_high);
          end else begin
            words[1+k] = garbage(0);
          end
        end
        for (int c = 0; c < 4; c++) begin
          words[4+c] = (c < children) ? level[taken+c].addr : garbage(0);
        end
        node.first = level[taken].first;
        node.last  = level[taken+children-1].last;
        taken += children;
        place_node(node.addr, host_addr, writable);
        write_node(host_addr, words, writable);
        built_nodes.push_back(host_addr);
        next.push_back(node);
      end
      level = next;
    end
    return level[0].addr;
  endfunction

  // Reference search, one whole node at a time
  typedef enum int {
    OUT_FOUND,
    OUT_NONE,
    OUT_MALFORMED,
    OUT_AXI,
    OUT_DEEP,
    OUT_DESCEND
  } outcome_e;

  typedef struct packed {
    outcome_e outcome;
    desc_t desc;
    longint unsigned child;
  } node_result_t;

  longint unsigned model_reads[$];

  // Cases seen by counted model runs
  bit model_counts = 0;
  int unsigned cover_base_vs = 0;
  int unsigned cover_base_g = 0;
  int unsigned cover_limit_vs = 0;
  int unsigned cover_limit_g = 0;
  int unsigned cover_g_reuse = 0;
  int unsigned cover_g_search = 0;
  int unsigned cover_wrap = 0;
  int unsigned cover_g_high = 0;
  int unsigned cover_low_negative = 0;
  int unsigned cover_g_denied = 0;
  int unsigned cover_no_access = 0;

  // A VS node read is an implicit G-stage access and needs R, A and U
  function automatic bit node_readable(input desc_t g);
    return g.perm[0] && g.perm[5] && g.perm[3];
  endfunction

  function automatic node_result_t model_node(input longint unsigned host_addr,
                                              input longint unsigned key, input int depth);
    node_result_t result;
    bit [63:0] words[8];
    bit error = 0;
    bit bad = 0;
    bit leaf;
    int count;
    result.outcome = OUT_NONE;
    result.desc = '0;
    result.child = 0;
    model_reads.push_back(host_addr);
    for (int i = 0; i < 8; i++) begin
      words[i] = mem_read(host_addr + 64'(8 * i));
      if (mem_error(host_addr + 64'(8 * i))) error = 1;
    end
    if (error) begin
      result.outcome = OUT_AXI;
      return result;
    end
    leaf  = words[0][1];
    count = int'(words[0][3:2]);
    if (!words[0][0] || words[0][63:4] != 0) bad = 1;
    if (leaf && (count == 0 || count == 3)) bad = 1;
    if (!leaf && count == 0) bad = 1;
    if (!bad && !leaf) begin
      for (int k = 0; k < count; k++) begin
        if (words[1+k][63:38] != 0) bad = 1;
        if (k > 0 && words[1+k] <= words[k]) bad = 1;
      end
      for (int c = 0; c <= count; c++) begin
        if (words[4+c][63:56] != 0 || words[4+c][5:0] != 0) bad = 1;
      end
    end
    if (!bad && leaf) begin
      for (int d = 0; d < count; d++) begin
        if (words[1+3*d][63:38] != 0 || words[2+3*d][63:38] != 0) bad = 1;
        if (words[3+3*d][63] || words[3+3*d][55:44] != 0) bad = 1;
        if (words[2+3*d] < words[1+3*d]) bad = 1;
      end
    end
    if (bad) begin
      result.outcome = OUT_MALFORMED;
      return result;
    end
    if (leaf) begin
      for (int d = count - 1; d >= 0; d--) begin
        if (longint'(words[1+3*d]) <= key && key <= longint'(words[2+3*d])) begin
          result.outcome = OUT_FOUND;
          result.desc.base = words[1+3*d][37:0];
          result.desc.limit = words[2+3*d][37:0];
          result.desc.offset = words[3+3*d][43:0];
          result.desc.perm = words[3+3*d][62:56];
        end
      end
      return result;
    end
    if (depth == DEPTH_MAX) begin
      result.outcome = OUT_DEEP;
      return result;
    end
    begin
      int child = 0;
      for (int k = 0; k < count; k++) if (longint'(words[1+k]) <= key) child++;
      result.outcome = OUT_DESCEND;
      result.child   = {words[4+child][55:6], 6'd0};
    end
    return result;
  endfunction

  function automatic node_result_t model_host_search(input longint unsigned root,
                                                     input longint unsigned key);
    node_result_t result;
    longint unsigned node = root;
    for (int depth = 1; depth <= DEPTH_MAX; depth++) begin
      result = model_node(node, key, depth);
      if (result.outcome != OUT_DESCEND) return result;
      node = result.child;
    end
    return result;
  endfunction

  // A VS table whose node addresses are GPAs, each through the last G range
  // that covers it or else the one a G search finds
  bit model_g_valid;
  desc_t model_g;

  function automatic node_result_t model_guest_search(
      input longint unsigned root, input longint unsigned key, input longint unsigned g_root);
    node_result_t result;
    longint unsigned node = root;
    for (int depth = 1; depth <= DEPTH_MAX; depth++) begin
      longint unsigned page = node >> 12;
      longint unsigned host_addr;
      if (!(model_g_valid && page < PN_LIMIT && longint'(model_g.base) <= page &&
            page <= longint'(model_g.limit))) begin
        if (page >= PN_LIMIT) begin
          result.outcome = OUT_NONE;
          return result;
        end
        if (model_counts) cover_g_search++;
        result = model_host_search(g_root, page);
        if (result.outcome != OUT_FOUND) return result;
        model_g_valid = 1;
        model_g = result.desc;
      end else if (model_counts) begin
        cover_g_reuse++;
      end
      if (!node_readable(model_g)) begin
        if (model_counts) cover_g_denied++;
        result.outcome = OUT_NONE;
        return result;
      end
      host_addr = (((page + longint'(model_g.offset)) & PPN_MASK) << 12) | (node & 64'hFC0);
      result = model_node(host_addr, key, depth);
      if (result.outcome != OUT_DESCEND) return result;
      node = result.child;
    end
    return result;
  endfunction

  // Expected outcome of one trigger
  typedef struct packed {
    bit started;
    outcome_e outcome;
    bit fill;
    bit [35:0] base;
    bit [35:0] limit;
    bit [43:0] offset;
    bit [6:0] perm_s1;
    bit [6:0] perm_g;
  } expect_t;

  function automatic expect_t model_run(input bit [1:0] stage, input longint unsigned page,
                                        input bit [50:0] root_s, input bit [50:0] root_vs,
                                        input bit [50:0] root_g, input bit ctx_valid);
    expect_t expected;
    node_result_t first;
    longint unsigned s_addr = longint'(root_s[49:0]) << 6;
    longint unsigned vs_addr = longint'(root_vs[49:0]) << 6;
    longint unsigned g_addr = longint'(root_g[49:0]) << 6;
    expected = '0;
    expected.outcome = OUT_NONE;
    model_reads.delete();
    model_g_valid = 0;
    case (stage)
      2'd0: expected.started = root_s[50];
      2'd1: expected.started = root_vs[50];
      2'd2: expected.started = root_g[50];
      default: expected.started = root_vs[50] && root_g[50];
    endcase
    if (!expected.started) return expected;
    case (stage)
      2'd0: first = model_host_search(s_addr, page);
      2'd1: first = model_host_search(vs_addr, page);
      2'd2: first = model_host_search(g_addr, page);
      default: first = model_guest_search(vs_addr, page, g_addr);
    endcase
    expected.outcome = first.outcome;
    if (first.outcome != OUT_FOUND) return expected;
    // A range needing a page at or above 2^36 cannot be held
    if (longint'(first.desc.limit) >= VPN_LIMIT) begin
      if (model_counts && stage == 2'd2) cover_g_high++;
      return expected;
    end
    expected.base   = first.desc.base[35:0];
    expected.limit  = first.desc.limit[35:0];
    expected.offset = first.desc.offset;
    if (stage == 2'd2) expected.perm_g = first.desc.perm;
    else expected.perm_s1 = first.desc.perm;
    if (stage == 2'd3) begin
      longint unsigned gpa = (page + longint'(first.desc.offset)) & PPN_MASK;
      node_result_t second;
      longint shift;
      longint low;
      longint high;
      if (gpa >= PN_LIMIT) return expected;
      second = model_host_search(g_addr, gpa);
      expected.outcome = second.outcome;
      if (second.outcome != OUT_FOUND) return expected;
      // GVA to GPA distance as a signed number
      shift = longint'(gpa) - longint'(page);
      low   = longint'(second.desc.base) - shift;
      high  = longint'(second.desc.limit) - shift;
      if (low > longint'(first.desc.base)) expected.base = 36'(low);
      if (high < longint'(first.desc.limit)) expected.limit = 36'(high);
      if (model_counts) begin
        if (low > longint'(first.desc.base)) cover_base_g++;
        else cover_base_vs++;
        if (high < longint'(first.desc.limit)) cover_limit_g++;
        else cover_limit_vs++;
        if (gpa < page) cover_wrap++;
        if (low < 0) cover_low_negative++;
      end
      expected.offset = 44'(first.desc.offset + second.desc.offset);
      expected.perm_g = second.desc.perm;
    end
    // A range whose every access faults is not filled: A clear, or U clear
    // at the G stage
    if (stage != 2'd2 && !expected.perm_s1[5]) begin
      if (model_counts) cover_no_access++;
      return expected;
    end
    if (stage[1] && !(expected.perm_g[5] && expected.perm_g[3])) begin
      if (model_counts) cover_no_access++;
      return expected;
    end
    expected.fill = ctx_valid;
    return expected;
  endfunction

endpackage
