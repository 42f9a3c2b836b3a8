// Top-level testbench helpers: model imports, stimulus random numbers, checks

package tb_pkg;

  import cpt_pkg::*;

  // Reference model
  import "DPI-C" function void cpt_model_reset();
  import "DPI-C" function void cpt_model_mem_write(input longint unsigned pa, input longint unsigned data);
  import "DPI-C" function longint unsigned cpt_model_mem_read(input longint unsigned pa);
  import "DPI-C" function void cpt_model_mem_set_error(input longint unsigned pa, input int resp);
  import "DPI-C" function int cpt_model_mem_error(input longint unsigned pa);
  import "DPI-C" function void cpt_model_alloc_init(input longint unsigned base, input longint unsigned limit);
  import "DPI-C" function longint unsigned cpt_model_alloc_table(input int pages);
  import "DPI-C" function int cpt_model_set_pte(
      input longint unsigned root_ppn,
      input int g_stage,
      input longint unsigned va,
      input int level,
      input longint unsigned pte);
  import "DPI-C" function longint unsigned cpt_model_pte_address(
      input longint unsigned root_ppn,
      input int g_stage,
      input longint unsigned va,
      input int level);
  import "DPI-C" function void cpt_model_translate(
      input longint unsigned satp,
      input longint unsigned vsatp,
      input longint unsigned hgatp,
      input longint unsigned va_page,
      input int access,
      input int priv,
      input int virt,
      input int sum,
      input int mxr,
      input int vmxr,
      output int result,
      output longint unsigned ppn,
      output int size,
      output int perm_s1,
      output int perm_g,
      output longint unsigned gpa_page,
      output int implicit_access,
      output int reads);

  // Shootdown commands travel as cmd_t[111:76], first_page and last_page
  import "DPI-C" function void cpt_model_fence_command(
      input int kind,
      input longint unsigned rs1,
      input int rs1_zero,
      input int rs2,
      input int rs2_zero,
      input int vmid_now,
      output longint unsigned header,
      output longint unsigned first_page,
      output longint unsigned last_page);
  import "DPI-C" function void cpt_model_apb_command(
      input int unsigned base_lo,
      input int unsigned base_hi,
      input int unsigned len_lo,
      input int unsigned len_hi,
      input int unsigned asid_reg,
      input int unsigned vmid_reg,
      input int unsigned op_reg,
      output longint unsigned header,
      output longint unsigned first_page,
      output longint unsigned last_page);
  import "DPI-C" function void cpt_model_l1_span(
      input longint unsigned header,
      input longint unsigned first_page,
      input longint unsigned last_page,
      output longint unsigned l1_first_page,
      output longint unsigned l1_last_page);
  import "DPI-C" function int cpt_model_command_covers(
      input longint unsigned header,
      input longint unsigned first_page,
      input longint unsigned last_page,
      input int stage,
      input int asid,
      input int vmid,
      input int global_entry,
      input longint unsigned span_first,
      input longint unsigned span_last);
  import "DPI-C" function longint unsigned cpt_model_update(
      input longint unsigned pa,
      input longint unsigned value,
      input int stage,
      input int asid,
      input int vmid,
      input int global_entry,
      input longint unsigned span_first,
      input longint unsigned span_last);
  import "DPI-C" function longint unsigned cpt_model_update_serial();
  import "DPI-C" function int cpt_model_pending_changes();
  import "DPI-C" function int cpt_model_retire(
      input longint unsigned header,
      input longint unsigned first_page,
      input longint unsigned last_page,
      input longint unsigned issued_after);
  import "DPI-C" function void cpt_model_retire_all();
  import "DPI-C" function int cpt_model_variants();
  import "DPI-C" function void cpt_model_variant_apply(input int variant);
  import "DPI-C" function void cpt_model_variant_restore();
  import "DPI-C" function int unsigned cpt_model_register(input string name);

  // Range tables
  import "DPI-C" function int cpt_model_range_search(
      input longint unsigned satp,
      input longint unsigned vsatp,
      input longint unsigned hgatp,
      input longint unsigned root_s,
      input longint unsigned root_vs,
      input longint unsigned root_g,
      input longint unsigned va_page,
      input int virt,
      output int stage,
      output longint unsigned first_page,
      output longint unsigned last_page,
      output longint unsigned offset,
      output int perm_s1,
      output int perm_g,
      output longint unsigned leaf,
      output longint unsigned g_leaf,
      output int error);
  import "DPI-C" function int cpt_model_range_translate(
      input longint unsigned satp,
      input longint unsigned vsatp,
      input longint unsigned hgatp,
      input longint unsigned root_s,
      input longint unsigned root_vs,
      input longint unsigned root_g,
      input longint unsigned va_page,
      input int access,
      input int priv,
      input int virt,
      input int sum,
      input int mxr,
      input int vmxr,
      output int result,
      output longint unsigned ppn,
      output int perm_s1,
      output int perm_g,
      output int stage,
      output longint unsigned first_page,
      output longint unsigned last_page,
      output longint unsigned leaf,
      output longint unsigned g_leaf);
  import "DPI-C" function int cpt_model_range_path_length();
  import "DPI-C" function longint unsigned cpt_model_range_path(input int index);
  import "DPI-C" function void cpt_model_range_begin(input longint unsigned seed);
  import "DPI-C" function void cpt_model_range_add(
      input longint unsigned first_page,
      input longint unsigned last_page,
      input longint unsigned attribute);
  import "DPI-C" function longint unsigned cpt_model_range_build(
      input int depth,
      input longint unsigned address_delta);
  import "DPI-C" function int cpt_model_range_node_count();
  import "DPI-C" function longint unsigned cpt_model_range_node(
      input int index,
      output int leaf,
      output int depth);

  function automatic cmd_t cmd_from_words(longint unsigned header, longint unsigned first_page,
                                          longint unsigned last_page);
    cmd_t cmd;
    cmd = {header[35:0], first_page[PN_W-1:0], last_page[PN_W-1:0]};
    return cmd;
  endfunction

  function automatic longint unsigned cmd_header(cmd_t cmd);
    return longint'(cmd[$bits(cmd_t)-1:2*PN_W]);
  endfunction

  function automatic string cmd_text(cmd_t cmd);
    return $sformatf("op %0d stage_vs %b asid_all %b vmid_all %b asid %h vmid %h pages %h..%h",
                     cmd.op, cmd.stage_vs, cmd.asid_all, cmd.vmid_all, cmd.asid, cmd.vmid,
                     cmd.first_page, cmd.last_page);
  endfunction

  // Shootdown progress, for the response bound: every command applied while a request is
  // outstanding may cost its walks one more attempt and stalls the front end.
  longint unsigned commands_issued = 0;
  longint unsigned commands_applied = 0;
  longint unsigned command_allowance = 0;
  int unsigned     stale_responses = 0;

  // Range entries. A range hit is allowed only from an entry that a search could have filled:
  // its leaf nodes were read after the last completed command that covers the entry was
  // issued (and after the last reset), and before the request was accepted.
  typedef struct {
    longint unsigned header;
    longint unsigned first_page;
    longint unsigned last_page;
    longint unsigned issue_cycle;
  } done_command_t;

  longint unsigned node_serves[longint unsigned][$];
  done_command_t   done_commands[$];
  longint unsigned range_reset_cycle = 0;
  int unsigned     range_responses = 0;
  int unsigned     range_responses_by_stage[4] = '{0, 0, 0, 0};
  int unsigned     range_errors_possible = 0;

  // Labels group requests for latency and rate figures
  localparam int NUM_LABELS = 16;
  localparam int LABEL_NONE = 0;
  localparam int LABEL_HIT_4K = 1;
  localparam int LABEL_HIT_2M = 2;
  localparam int LABEL_HIT_1G = 3;
  localparam int LABEL_HIT_512G = 4;
  localparam int LABEL_LOOKUP = 5;
  localparam int LABEL_FIRST = 6;
  localparam int LABEL_STREAM_4K = 8;
  localparam int LABEL_STREAM_2M = 9;
  localparam int LABEL_STREAM_1G = 10;
  localparam int LABEL_STREAM_MIXED = 11;
  localparam int LABEL_HIT_RANGE = 12;
  localparam int LABEL_STREAM_RANGE = 13;
  localparam int LABEL_STREAM_RANGE_MIXED = 14;

  // PTE bits
  localparam longint unsigned PTE_VALID = 64'h001;
  localparam longint unsigned PTE_READ = 64'h002;
  localparam longint unsigned PTE_WRITE = 64'h004;
  localparam longint unsigned PTE_EXEC = 64'h008;
  localparam longint unsigned PTE_USER = 64'h010;
  localparam longint unsigned PTE_GLOBAL = 64'h020;
  localparam longint unsigned PTE_ACCESSED = 64'h040;
  localparam longint unsigned PTE_DIRTY = 64'h080;

  typedef struct {
    l1_req_t req;
    int      label;
  } tb_item_t;

  // Error log
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  function automatic void fail(string message);
    error_count++;
    $display("ERROR [%0t] %s", $time, message);
    if (error_count >= error_limit) begin
      $fatal(1, "TEST FAILED: %0d errors", error_count);
    end
  endfunction

  // xorshift64* so that a seed gives the same stimulus in every simulator
  longint unsigned rng_state;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
    if (rng_state == 0) rng_state = 64'h1;
  endfunction

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return low + int'((rng_next() >> 11) % span);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_range(0, 99) < percent;
  endfunction

  // Reads of one walk attempt without walk caches, as the specification bounds them
  function automatic int walk_reads_limit(input context_t context_value, input l1_req_t req);
    bit first_stage;
    bit g_stage;
    first_stage = req.virt ? context_value.vsatp.mode == MODE_SV48 :
                             context_value.satp.mode == MODE_SV48;
    g_stage = req.virt && context_value.hgatp.mode == MODE_SV48;
    if (first_stage && g_stage) return 24;
    return first_stage || g_stage ? 4 : 0;
  endfunction

  // Expected response from the reference model
  function automatic l1_resp_t model_expect(input context_t context_value, input l1_req_t req,
                                            output int reads);
    int result;
    longint unsigned ppn;
    int size;
    int perm_s1;
    int perm_g;
    longint unsigned gpa_page;
    int implicit_access;
    l1_resp_t expected;

    cpt_model_translate(longint'(context_value.satp), longint'(context_value.vsatp),
                        longint'(context_value.hgatp), longint'(req.va_page),
                        int'(req.access), int'(req.priv), int'(req.virt), int'(req.sum),
                        int'(req.mxr), int'(req.vmxr), result, ppn, size, perm_s1, perm_g,
                        gpa_page, implicit_access, reads);

    // A value out of range means the model and the testbench disagree on the API
    if (result < 0 || result > 3 || size < 0 || size > 2 || (ppn >> PPN_W) != 0 ||
        (gpa_page >> PN_W) != 0 || perm_s1 < 0 || perm_s1 > 127 || perm_g < 0 ||
        perm_g > 127 || implicit_access < 0 || implicit_access > 1) begin
      fail($sformatf("model returned out-of-range fields for va_page %h: result %0d size %0d",
                     req.va_page, result, size));
    end

    // The model walks without caches, so its count is the most a design walk may read
    if (reads > walk_reads_limit(context_value, req)) begin
      fail($sformatf("model walk of %0d reads for va_page %h, more than the %0d allowed",
                     reads, req.va_page, walk_reads_limit(context_value, req)));
    end

    expected.tag = req.tag;
    expected.result = result_e'(result[1:0]);
    expected.ppn = ppn[PPN_W-1:0];
    expected.size = page_size_e'(size[1:0]);
    expected.perm_s1 = pte_perm_t'(perm_s1[6:0]);
    expected.perm_g = pte_perm_t'(perm_g[6:0]);
    expected.gpa_page = gpa_page[PN_W-1:0];
    expected.implicit_access = implicit_access[0];
    return expected;
  endfunction

  function automatic bit served_between(longint unsigned address, longint unsigned first_cycle,
                                        longint unsigned end_cycle);
    if (!node_serves.exists(address)) return 0;
    for (int i = 0; i < node_serves[address].size(); i++) begin
      if (node_serves[address][i] >= first_cycle && node_serves[address][i] < end_cycle) return 1;
    end
    return 0;
  endfunction

  function automatic bit range_entry_present(input context_t context_value, input int stage,
                                             input longint unsigned first_page,
                                             input longint unsigned last_page,
                                             input longint unsigned leaf,
                                             input longint unsigned g_leaf,
                                             input bit global_entry,
                                             input longint unsigned accept_cycle);
    longint unsigned horizon;
    int asid;
    int vmid;
    horizon = range_reset_cycle;
    asid = stage == STAGE_S ? int'(context_value.satp.asid) :
           stage == STAGE_G ? 0 : int'(context_value.vsatp.asid);
    vmid = stage == STAGE_S ? 0 : int'(context_value.hgatp.vmid);
    foreach (done_commands[i]) begin
      if (done_commands[i].issue_cycle > horizon &&
          cpt_model_command_covers(done_commands[i].header, done_commands[i].first_page,
                                   done_commands[i].last_page, stage, asid, vmid,
                                   int'(global_entry), first_page, last_page) != 0) begin
        horizon = done_commands[i].issue_cycle;
      end
    end
    if (stage != STAGE_G && !served_between(leaf, horizon, accept_cycle)) return 0;
    if ((stage == STAGE_G || stage == STAGE_VSG) && !served_between(g_leaf, horizon, accept_cycle)) begin
      return 0;
    end
    return 1;
  endfunction

  // Answer of a range hit for the request, from the range tables as memory holds them now
  function automatic bit range_expect(input context_t context_value, input l1_req_t req,
                                      input longint unsigned accept_cycle,
                                      output l1_resp_t expected, output int stage);
    int result;
    longint unsigned ppn;
    int perm_s1;
    int perm_g;
    longint unsigned first_page;
    longint unsigned last_page;
    longint unsigned leaf;
    longint unsigned g_leaf;
    expected = '0;
    if (cpt_model_range_translate(longint'(context_value.satp), longint'(context_value.vsatp),
                                  longint'(context_value.hgatp),
                                  longint'(context_value.range_root_s),
                                  longint'(context_value.range_root_vs),
                                  longint'(context_value.range_root_g), longint'(req.va_page),
                                  int'(req.access), int'(req.priv), int'(req.virt), int'(req.sum),
                                  int'(req.mxr), int'(req.vmxr), result, ppn, perm_s1, perm_g,
                                  stage, first_page, last_page, leaf, g_leaf) == 0) begin
      return 0;
    end
    // A stage-1 descriptor with G set fills a global entry
    if (!range_entry_present(context_value, stage, first_page, last_page, leaf, g_leaf,
                             stage != STAGE_G && perm_s1[4], accept_cycle)) begin
      return 0;
    end
    expected.tag = req.tag;
    expected.result = result_e'(result[1:0]);
    expected.ppn = ppn[PPN_W-1:0];
    expected.size = SIZE_4K;
    expected.perm_s1 = pte_perm_t'(perm_s1[6:0]);
    expected.perm_g = pte_perm_t'(perm_g[6:0]);
    return 1;
  endfunction

  // ERROR bit that the search for a request's page would set
  function automatic int range_error_of(input context_t context_value, input l1_req_t req);
    int stage;
    longint unsigned first_page;
    longint unsigned last_page;
    longint unsigned offset;
    int perm_s1;
    int perm_g;
    longint unsigned leaf;
    longint unsigned g_leaf;
    int error;
    void'(cpt_model_range_search(longint'(context_value.satp), longint'(context_value.vsatp),
                                 longint'(context_value.hgatp),
                                 longint'(context_value.range_root_s),
                                 longint'(context_value.range_root_vs),
                                 longint'(context_value.range_root_g), longint'(req.va_page),
                                 int'(req.virt), stage, first_page, last_page, offset, perm_s1,
                                 perm_g, leaf, g_leaf, error));
    return error;
  endfunction

  // Ordering rule: a response may carry the translation of memory as it is now, or of memory
  // as it was before a PTE change whose covering command has not completed at this node.
  // The model keeps each changed PTE's old value until such a command completes (the L1
  // invalidate carrying it is acknowledged by both L1s), and then only the new value is
  // accepted.
  // A range hit may answer in place of the page tables where a range entry can be present.
  function automatic bit response_allowed(input context_t context_value, input l1_req_t req,
                                          input l1_resp_t resp, output l1_resp_t expected,
                                          input longint unsigned accept_cycle = 0);
    int reads;
    int variants;
    l1_resp_t old_expected;
    l1_resp_t range_answer;
    int stage;
    expected = model_expect(context_value, req, reads);
    if (resp === expected) return 1;
    if (range_expect(context_value, req, accept_cycle, range_answer, stage) &&
        resp === range_answer) begin
      range_responses++;
      range_responses_by_stage[stage]++;
      return 1;
    end
    variants = cpt_model_variants();
    for (int variant = 0; variant < variants; variant++) begin
      bit range_match;
      cpt_model_variant_apply(variant);
      old_expected = model_expect(context_value, req, reads);
      range_match = range_expect(context_value, req, accept_cycle, range_answer, stage) &&
                    resp === range_answer;
      cpt_model_variant_restore();
      if (resp === old_expected || range_match) begin
        expected = range_match ? range_answer : old_expected;
        if (range_match) begin
          range_responses++;
          range_responses_by_stage[stage]++;
        end
        stale_responses++;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic string resp_text(input l1_resp_t resp);
    return $sformatf("tag %0d result %0d ppn %h size %0d perm_s1 %b perm_g %b gpa_page %h implicit %b",
                     resp.tag, resp.result, resp.ppn, resp.size, resp.perm_s1, resp.perm_g,
                     resp.gpa_page, resp.implicit_access);
  endfunction

  function automatic string req_text(input l1_req_t req);
    return $sformatf("tag %0d va_page %h access %0d priv %0d virt %b sum %b mxr %b vmxr %b",
                     req.tag, req.va_page, req.access, req.priv, req.virt, req.sum, req.mxr,
                     req.vmxr);
  endfunction

  function automatic l1_req_t make_req(longint unsigned va_page, access_e access, priv_e priv,
                                       bit virt = 0, bit sum = 0, bit mxr = 0, bit vmxr = 0);
    l1_req_t req;
    req.tag = '0;
    req.va_page = va_page[VA_PAGE_W-1:0];
    req.access = access;
    req.priv = priv;
    req.virt = virt;
    req.sum = sum;
    req.mxr = mxr;
    req.vmxr = vmxr;
    return req;
  endfunction

  function automatic satp_t make_satp(logic [3:0] mode, int unsigned asid, longint unsigned ppn);
    satp_t satp;
    satp.mode = mode;
    satp.asid = asid[ASID_W-1:0];
    satp.ppn = ppn[PPN_W-1:0];
    return satp;
  endfunction

  // Page tables
  function automatic longint unsigned new_table();
    longint unsigned ppn;
    ppn = cpt_model_alloc_table(1);
    if (ppn == '1) fail("table region exhausted");
    return ppn;
  endfunction

  function automatic longint unsigned leaf_pte(longint unsigned ppn, longint unsigned flags);
    return (ppn << 10) | flags | PTE_VALID;
  endfunction

  function automatic void write_pte(longint unsigned root_ppn, longint unsigned va_page,
                                    int level, longint unsigned pte);
    if (cpt_model_set_pte(root_ppn, 0, va_page << 12, level, pte) != 0) begin
      fail($sformatf("table builder refused pte %h at level %0d for va_page %h", pte, level,
                     va_page));
    end
  endfunction

  // Address of the PTE at a level on the path of va_page, following the table as written.
  // Every level above must hold a valid non-leaf PTE.
  function automatic longint unsigned pte_address(longint unsigned root_ppn,
                                                  longint unsigned va_page, int level);
    longint unsigned table_ppn;
    longint unsigned pte;
    longint unsigned address;
    table_ppn = root_ppn;
    for (int current = 3; current >= level; current--) begin
      address = (table_ppn << 12) | (((va_page >> (9 * current)) & 64'h1ff) << 3);
      if (current == level) break;
      pte = cpt_model_mem_read(address);
      table_ppn = (pte >> 10) & ((64'h1 << PPN_W) - 1);
    end
    return address;
  endfunction

endpackage
