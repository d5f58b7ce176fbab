// Reference model self-test

module tb_ref_model;
  import zt_pkg::*;
  import zt_ref_pkg::*;

  zt_mem_image mem;
  zt_ref_model model;
  zt_ctx_t ctx;
  logic [PPN_W-1:0] root_ppn[string];
  logic [3:0] root_mode[string];
  logic [15:0] root_id[string];
  bit root_gstage[string];
  logic [63:0] named_value[string];

  string file_name;
  string line_text;
  int line_number;
  int checks;
  int errors;
  int cross_checks;
  string dump_dir;
  int dump_file;
  bit dump_pages[bit [PPN_W-1:0]];

  typedef struct {
    int line;
    string mode;
    logic virt;
    zt_priv_e priv;
    zt_access_e access;
    logic [63:0] va;
    zt_ctx_t ctx;
    string answer;
    zt_ref_result_t result;
  } zt_dump_access_t;
  zt_dump_access_t dump_accesses[$];

  // Answers of the accesses of the last shared walk
  zt_ref_result_t walk_results[$];

  // A case that applies hardware updates runs on the image as it was at its first check, which
  // no line but apply may change after that check
  bit dump_checked;
  bit dump_applied;
  bit dump_edited;
  longint unsigned dump_image_at;

  // Split a line into words, dropping a trailing comment
  function automatic void split_words(input string text, output string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "#") break;
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic void split_fields(input string text, output string fields[$]);
    string field;
    fields.delete();
    field = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == ":") begin
        fields.push_back(field);
        field = "";
      end else begin
        field = {field, string'(text[i])};
      end
    end
    fields.push_back(field);
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR %s:%0d: %s", file_name, line_number, message);
    $display("      %s", line_text);
  endfunction

  function automatic logic [63:0] parse_hex(input string text);
    string digits;
    logic [63:0] value;
    digits = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != "_") digits = {digits, string'(text[i])};
    end
    if (digits.len() > 2 && digits.substr(0, 1) == "0x")
      digits = digits.substr(2, digits.len() - 1);
    if ($sscanf(digits, "%h", value) != 1) fail($sformatf("bad number %s", text));
    return value;
  endfunction

  function automatic void need_root(input string name);
    if (!root_ppn.exists(name)) fail($sformatf("unknown root %s", name));
  endfunction

  // A number, $NAME or $NAME+OFFSET for a value kept by let, or ptea:ROOT:VA:LEVEL
  // for the address of one PTE
  function automatic logic [63:0] parse_value(input string text);
    string fields[$];
    if (text.len() > 1 && text[0] == "$") begin
      int plus;
      string name;
      plus = text.len();
      for (int i = 1; i < text.len(); i++) if (text[i] == "+") plus = i;
      name = text.substr(1, plus - 1);
      if (!named_value.exists(name)) begin
        fail($sformatf("unknown value %s", name));
        return '0;
      end
      if (plus == text.len()) return named_value[name];
      return named_value[name] + parse_hex(text.substr(plus + 1, text.len() - 1));
    end
    if (text.len() > 5 && text.substr(0, 4) == "ptea:") begin
      split_fields(text.substr(5, text.len() - 1), fields);
      if (fields.size() != 3) begin
        fail($sformatf("bad PTE address %s", text));
        return '0;
      end
      need_root(fields[0]);
      return 64'(mem.pte_addr(root_ppn[fields[0]], root_mode[fields[0]], parse_value(fields[1]),
                              int'(parse_hex(fields[2]))));
    end
    return parse_hex(text);
  endfunction

  function automatic logic [3:0] parse_mode(input string text);
    if (text == "sv39") return MODE_SV39;
    if (text == "sv48") return MODE_SV48;
    if (text != "bare") fail($sformatf("bad mode %s", text));
    return MODE_BARE;
  endfunction

  function automatic zt_size_e parse_size(input string text);
    if (text == "4K") return SIZE_4K;
    if (text == "64K") return SIZE_64K;
    if (text == "2M") return SIZE_2M;
    if (text == "1G") return SIZE_1G;
    if (text != "512G") fail($sformatf("bad size %s", text));
    return SIZE_512G;
  endfunction

  // Flags as letters of D A G U X W R V, or - for none
  function automatic logic [7:0] parse_flags(input string text);
    logic [7:0] flags;
    flags = '0;
    for (int i = 0; i < text.len(); i++) begin
      case (text[i])
        "V": flags[BIT_V] = 1'b1;
        "R": flags[BIT_R] = 1'b1;
        "W": flags[BIT_W] = 1'b1;
        "X": flags[BIT_X] = 1'b1;
        "U": flags[BIT_U] = 1'b1;
        "G": flags[BIT_G] = 1'b1;
        "A": flags[BIT_A] = 1'b1;
        "D": flags[BIT_D] = 1'b1;
        "-": ;
        default: fail($sformatf("bad flag %s", text));
      endcase
    end
    return flags;
  endfunction

  function automatic zt_priv_e parse_priv(input string text);
    if (text == "U") return PRIV_U;
    if (text == "M") return PRIV_M;
    if (text != "S") fail($sformatf("bad privilege %s", text));
    return PRIV_S;
  endfunction

  // s is a speculative store
  function automatic zt_access_e parse_access(input string text);
    if (text == "L") return ACC_LOAD;
    if (text == "S" || text == "s") return ACC_STORE;
    if (text == "H") return ACC_HLVX;
    if (text != "X") fail($sformatf("bad access %s", text));
    return ACC_FETCH;
  endfunction

  function automatic zt_exc_e parse_exc(input string text);
    if (text == "page") return EXC_PAGE;
    if (text == "guest") return EXC_GUEST_PAGE;
    if (text != "access") fail($sformatf("bad exception %s", text));
    return EXC_ACCESS;
  endfunction

  function automatic zt_reason_e parse_reason(input string text);
    case (text)
      "invalid": return RSN_INVALID;
      "resenc": return RSN_RESERVED_ENC;
      "resbits": return RSN_RESERVED_BITS;
      "nonleaf": return RSN_NONLEAF_LAST;
      "perm": return RSN_PERMISSION;
      "aclear": return RSN_A_CLEAR;
      "dclear": return RSN_D_CLEAR;
      "misaligned": return RSN_MISALIGNED;
      "pbmt": return RSN_PBMT;
      "noncanon": return RSN_NONCANONICAL;
      "gparange": return RSN_GPA_RANGE;
      "pmp": return RSN_PMP;
      "buserr": return RSN_BUS_ERROR;
      default: fail($sformatf("bad reason %s", text));
    endcase
    return RSN_NONE;
  endfunction

  // Set one context field from KEY=VALUE
  function automatic void set_ctx(input string text);
    int split;
    string key;
    string value;
    split = -1;
    for (int i = 0; i < text.len(); i++) if (text[i] == "=") split = i;
    if (split < 1) begin
      fail($sformatf("bad context field %s", text));
      return;
    end
    key = text.substr(0, split - 1);
    value = text.substr(split + 1, text.len() - 1);
    if (key == "satp" || key == "vsatp" || key == "hgatp") begin
      zt_satp_t satp;
      zt_hgatp_t hgatp;
      satp = '0;
      hgatp = '0;
      if (value != "bare") begin
        need_root(value);
        satp = {root_mode[value], root_id[value], root_ppn[value]};
        hgatp = {root_mode[value], 2'b00, root_id[value][VMID_W-1:0], root_ppn[value]};
      end
      if (key == "satp") ctx.satp = satp;
      else if (key == "vsatp") ctx.vsatp = satp;
      else ctx.hgatp = hgatp;
      return;
    end
    case (key)
      "sum": ctx.sum = (value == "1");
      "mxr": ctx.mxr = (value == "1");
      "vsum": ctx.vsum = (value == "1");
      "vmxr": ctx.vmxr = (value == "1");
      "menv": ctx.menv_pbmte = (value == "1");
      "henv": ctx.henv_pbmte = (value == "1");
      "madue": ctx.menv_adue = (value == "1");
      "hadue": ctx.henv_adue = (value == "1");
      default: fail($sformatf("bad context field %s", text));
    endcase
  endfunction

  // Compare the model with zt_perm_check where the walk gave an entry
  function automatic void cross_check(input zt_ref_result_t result, input logic virt,
                                      input zt_access_e access, input zt_priv_e priv);
    zt_check_t check;
    zt_exc_e expected_exc;
    zt_reason_e expected_reason;
    if (result.bare || !result.entry_valid || result.nonspec || result.fault.implicit) return;
    expected_exc = EXC_NONE;
    expected_reason = RSN_NONE;
    if (result.fault.reason == RSN_PERMISSION || result.fault.reason == RSN_D_CLEAR) begin
      expected_exc = result.fault.exc;
      expected_reason = result.fault.reason;
    end else if (result.fault.exc != EXC_NONE) begin
      return;
    end
    check = zt_perm_check(result.entry.leaf, virt, result.entry.tag.s1_bare,
                          result.entry.tag.g_bare, access, priv, ctx);
    cross_checks++;
    if (check.exc != expected_exc || check.reason != expected_reason)
      fail($sformatf("zt_perm_check gives %s %s, model %s %s", check.exc.name(),
                     check.reason.name(), expected_exc.name(), expected_reason.name()));
  endfunction

  // Keep one access for the instruction-set simulator run
  function automatic void dump_check(input string words[$], input logic virt, input zt_priv_e priv,
                                     input zt_access_e access, input logic [63:0] va,
                                     input zt_ref_result_t result);
    zt_dump_access_t item;
    item.line = line_number;
    item.mode = $sformatf("%s %s %s", words[1], words[2], words[3]);
    item.virt = virt;
    item.priv = priv;
    item.access = access;
    item.va = va;
    item.ctx = ctx;
    item.answer = model.describe(result);
    item.result = result;
    dump_accesses.push_back(item);
  endfunction

  // Predict every kept access again on the final image, which is the one the simulator
  // runs, and refuse a case whose image changed under an earlier access
  function automatic void dump_predictions();
    zt_ref_result_t result;
    logic [63:0] value;
    foreach (dump_accesses[i]) begin
      zt_dump_access_t item;
      item = dump_accesses[i];

      // with updates applied, the simulator makes each access on the image of its own time
      if (dump_applied) result = item.result;
      else result = model.translate(item.ctx, item.virt, item.priv, item.access, item.va);
      if (model.describe(result) != item.answer) begin
        line_number = item.line;
        line_text = $sformatf("check %s %h", item.mode, item.va);
        fail($sformatf("a later line changes this answer from %s to %s", item.answer,
                       model.describe(result)));
      end
      value = 64'd0;
      if (result.bare || result.fault.exc == EXC_NONE) begin
        value = mem.read64({result.pa[PA_W-1:3], 3'd0});
        dump_pages[result.pa[PA_W-1:12]] = 1'b1;
      end
      $fdisplay(dump_file, "check %0d %s %h %h %h %h %0d%0d%0d%0d%0d%0d%0d%0d %0d %s %s %h %h %0d %h",
                item.line, item.mode, item.va, item.ctx.satp, item.ctx.vsatp, item.ctx.hgatp,
                item.ctx.henv_adue, item.ctx.menv_adue, item.ctx.henv_pbmte,
                item.ctx.menv_pbmte, item.ctx.vmxr, item.ctx.vsum,
                item.ctx.mxr, item.ctx.sum, result.bare, result.fault.exc.name(),
                result.fault.reason.name(), result.pa, result.fault.gpa, result.fault.implicit,
                value);
    end
  endfunction

  // Write the image: every PTE word, each tagged page that a check reaches, and the PMP
  // and bus-error ranges. With updates applied, the words are those of the first check's
  // image, and each word an update changed follows with its final value.
  function automatic void dump_image();
    logic [PA_W-4:0] word_index;
    logic [PPN_W-1:0] ppn;
    logic [63:0] loaded;
    if (dump_applied && dump_edited)
      fail("a case that applies updates changes its tables after its first check");
    if (mem.words.first(word_index)) begin
      do begin
        loaded = dump_applied ? mem.read64_at({word_index, 3'd0}, dump_image_at) :
            mem.words[word_index];
        $fdisplay(dump_file, "word %h %h", {word_index, 3'd0}, loaded);
        if (loaded != mem.words[word_index])
          $fdisplay(dump_file, "final %h %h", {word_index, 3'd0}, mem.words[word_index]);
      end while (mem.words.next(word_index));
    end
    if (dump_pages.first(ppn)) begin
      do begin
        if (!mem.table_page.exists(ppn))
          $fdisplay(dump_file, "page %h %h", {ppn, 12'd0}, mem.page_tag(ppn));
      end while (dump_pages.next(ppn));
    end
    foreach (mem.pmp_denies[i])
      $fdisplay(dump_file, "pmpdeny %h %h", mem.pmp_denies[i].lo, mem.pmp_denies[i].hi);
    foreach (mem.bus_errors[i])
      $fdisplay(dump_file, "buserr %h %h", mem.bus_errors[i].lo, mem.bus_errors[i].hi);
  endfunction

  // Compare a result with the expectation words of a check: -, bare PA, ok PA PBMT SIZE
  // VS_SIZE GLOBAL, nonspec, or fault EXC REASON GPA IMPLICIT
  function automatic bit expected(input zt_ref_result_t result, input string words[$],
                                  output string want);
    bit match;
    match = 1'b0;
    if (words[0] == "-" && words.size() == 1) begin
      want = "";
      match = 1'b1;
    end else if (words[0] == "bare" && words.size() == 2) begin
      want = $sformatf("bare pa=%h", parse_value(words[1]));
      match = result.bare && result.pa == parse_value(words[1]);
    end else if (words[0] == "ok" && words.size() == 6) begin
      want = $sformatf("pa=%h pbmt=%s size=%s vs_size=%s glob=%s", parse_value(words[1]),
                       words[2], words[3], words[4], words[5]);
      match = !result.bare && result.fault.exc == EXC_NONE && !result.nonspec &&
          result.pa == PA_W'(parse_value(words[1])) &&
          result.pbmt == 2'(parse_hex(words[2])) &&
          result.entry.tag.size == parse_size(words[3]) &&
          result.entry.leaf.vs_size == parse_size(words[4]) &&
          result.entry.tag.glob == (words[5] == "1");
    end else if (words[0] == "nonspec" && words.size() == 1) begin
      want = "retry non-speculative";
      match = result.nonspec && result.fault.exc == EXC_NONE;
    end else if (words[0] == "fault" && words.size() == 5) begin
      want = $sformatf("fault %s %s gpa=%h implicit=%s", words[1], words[2],
                       parse_value(words[3]), words[4]);
      match = result.fault.exc == parse_exc(words[1]) &&
          result.fault.reason == parse_reason(words[2]) &&
          result.fault.gpa == GPA_W'(parse_value(words[3])) &&
          result.fault.implicit == (words[4] == "1");
    end else begin
      fail("bad expectation");
      return 1'b1;
    end
    return match;
  endfunction

  // Run one check line
  function automatic void run_check(input string words[$]);
    logic virt;
    zt_priv_e priv;
    zt_access_e access;
    logic [63:0] va;
    zt_ref_result_t result;
    string got;
    string want;
    if (words.size() < 6) begin
      fail("short check");
      return;
    end
    virt = (words[1] == "1");
    priv = parse_priv(words[2]);
    access = parse_access(words[3]);
    va = parse_hex(words[4]);
    result = model.translate(ctx, virt, priv, access, va, words[3] != "s");
    got = model.describe(result);
    checks++;
    // the instruction-set simulator sees only the final tables
    if (dump_file != 0 && model.first_stage_version < 0 && model.gstage_version < 0) begin
      if (!dump_checked) dump_image_at = mem.writes;
      dump_checked = 1'b1;
      dump_check(words, virt, priv, access, va, result);
    end
    if (!expected(result, words[5:$], want))
      fail($sformatf("expected %s, model gives %s", want, got));
    if (result.fault.reason == RSN_NONCANONICAL &&
        zt_va_canonical(va, virt ? ctx.vsatp.mode : ctx.satp.mode))
      fail("zt_va_canonical accepts an address the model calls non-canonical");
    cross_check(result, virt, access, priv);
  endfunction

  // Run the accesses of one shared walk: walk V VA PRIV ACCESS [PRIV ACCESS ...]
  function automatic void run_walk(input string words[$]);
    zt_ref_access_t accesses[$];
    zt_ref_access_t item;
    if (words.size() < 5 || words.size() % 2 != 1) begin
      fail("a walk needs V, VA and a privilege and access for each of its accesses");
      return;
    end
    for (int i = 3; i + 1 < words.size(); i += 2) begin
      item.priv = parse_priv(words[i]);
      item.access = parse_access(words[i + 1]);
      item.nonspec = (words[i + 1] != "s");
      accesses.push_back(item);
    end
    model.translate_walk(ctx, words[1] == "1", parse_hex(words[2]), accesses, walk_results);
  endfunction

  // Compare the answer of one access of the last walk: answer N EXPECTATION
  function automatic void check_answer(input string words[$]);
    int index;
    string want;
    index = int'(parse_hex(words[1]));
    checks++;
    if (index >= walk_results.size()) begin
      fail($sformatf("the last walk has no access %0d", index));
      return;
    end
    if (!expected(walk_results[index], words[2:$], want))
      fail($sformatf("access %0d of the walk: expected %s, model gives %s", index, want,
                     model.describe(walk_results[index])));
  endfunction

  // Compare the updates of the last check, in walk order, with ADDRESS=BITS items (BITS is
  // A, D or AD, the bits set), or - for none
  function automatic void check_updates(input string words[$]);
    string want;
    string got;
    string fields[$];
    string bits;
    logic [63:0] set;
    want = "";
    got = "";
    for (int i = 1; i < words.size(); i++) begin
      if (words[i] == "-") continue;
      fields.delete();
      for (int j = 0; j < words[i].len(); j++)
        if (words[i][j] == "=") begin
          fields.push_back(words[i].substr(0, j - 1));
          fields.push_back(words[i].substr(j + 1, words[i].len() - 1));
        end
      if (fields.size() != 2) begin
        fail($sformatf("bad update %s", words[i]));
        return;
      end
      want = {want, $sformatf(" %h=%s", parse_value(fields[0]), fields[1])};
    end
    foreach (model.updates[i]) begin
      set = model.updates[i].new_pte & ~model.updates[i].old_pte;
      bits = "";
      if (set[BIT_A]) bits = {bits, "A"};
      if (set[BIT_D]) bits = {bits, "D"};
      got = {got, $sformatf(" %h=%s", 64'(model.updates[i].pa), bits)};
    end
    checks++;
    if (want != got) fail($sformatf("expected updates%s, model makes%s", want == "" ? " none" : want,
                                    got == "" ? " none" : got));
  endfunction

  // Run one command line
  function automatic void run_line(input string words[$]);
    string name;
    if (words.size() == 0) return;
    name = (words.size() > 1) ? words[1] : "";
    if (dump_checked && words[0] != "check" && words[0] != "checkat" && words[0] != "apply" &&
        words[0] != "updates" && words[0] != "ctx" && words[0] != "let" && words[0] != "version" &&
        words[0] != "walk" && words[0] != "answer")
      dump_edited = 1'b1;
    case (words[0])
      "root", "groot": begin
        logic [3:0] mode;
        mode = parse_mode(words[2]);
        root_mode[name] = mode;
        root_id[name] = 16'(parse_hex(words[3]));
        root_gstage[name] = (words[0] == "groot");
        if (words[0] == "groot")
          root_ppn[name] = mem.new_groot(mode, VMID_W'(parse_hex(words[3]))).ppn;
        else root_ppn[name] = mem.new_root(mode, 16'(parse_hex(words[3]))).ppn;
      end
      "map": begin
        need_root(name);
        if (root_gstage[name])
          mem.gmap(root_ppn[name], root_mode[name], parse_value(words[2]),
                   PPN_W'(parse_value(words[3])), parse_size(words[4]), parse_flags(words[5]),
                   2'(parse_hex(words[6])));
        else
          mem.map(root_ppn[name], root_mode[name], parse_value(words[2]),
                  PPN_W'(parse_value(words[3])), parse_size(words[4]), parse_flags(words[5]),
                  2'(parse_hex(words[6])));
      end
      "setpte": begin
        need_root(name);
        mem.set_pte(root_ppn[name], root_mode[name], parse_value(words[2]),
                    int'(parse_hex(words[3])), parse_value(words[4]));
      end
      "modpte": begin
        logic [PA_W-1:0] addr;
        need_root(name);
        addr = mem.pte_addr(root_ppn[name], root_mode[name], parse_value(words[2]),
                            int'(parse_hex(words[3])));
        mem.write64(addr, (mem.read64(addr) | parse_hex(words[4])) & ~parse_hex(words[5]));
      end
      "let": named_value[name] = parse_value(words[2]);
      "gmappool": begin
        need_root(name);
        mem.gmap_pool(root_ppn[name], root_mode[name]);
      end
      "pmpdeny": begin
        logic [63:0] low;
        low = parse_value(words[1]);
        mem.add_pmp_deny(PA_W'(low), PA_W'((words.size() > 2) ? parse_value(words[2]) : low + 7));
      end
      "buserr": begin
        logic [63:0] low;
        low = parse_value(words[1]);
        mem.add_bus_error(PA_W'(low), PA_W'(low + 7),
                          (words[2] == "decerr") ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
      end
      "pmpwdeny": begin
        logic [63:0] low;
        low = parse_value(words[1]);
        mem.add_pmp_write_deny(PA_W'(low),
                               PA_W'((words.size() > 2) ? parse_value(words[2]) : low + 7));
      end
      "atomerr": begin
        logic [63:0] low;
        low = parse_value(words[1]);
        mem.add_atomic_error(PA_W'(low), PA_W'(low + 7), words[2] == "b",
                             (words[3] == "decerr") ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
      end
      "updates": check_updates(words);
      "apply": begin
        foreach (model.updates[i]) mem.write64(model.updates[i].pa, model.updates[i].new_pte);
        dump_applied = 1'b1;
      end
      "ctx": begin
        if (name == "clear") ctx = '0;
        else for (int i = 1; i < words.size(); i++) set_ctx(words[i]);
      end
      "check": run_check(words);
      "walk": run_walk(words);
      "answer": check_answer(words);
      "version": named_value[name] = 64'(mem.writes);
      "checkat": begin
        string check_words[$];
        check_words = words[3:$];
        check_words.push_front("check");
        model.first_stage_version = (words[1] == "now") ? -1 : longint'(parse_value(words[1]));
        model.gstage_version = (words[2] == "now") ? -1 : longint'(parse_value(words[2]));
        run_check(check_words);
        model.first_stage_version = -1;
        model.gstage_version = -1;
      end
      default: fail($sformatf("unknown command %s", words[0]));
    endcase
  endfunction

  function automatic string base_name(input string path);
    int start;
    start = 0;
    for (int i = 0; i < path.len(); i++) if (path[i] == "/") start = i + 1;
    return path.substr(start, path.len() - 1);
  endfunction

  // Run one case file on a fresh image
  task automatic run_file(input string path);
    int file;
    string words[$];
    int file_checks;
    file_name = path;
    file = $fopen(path, "r");
    if (file == 0) begin
      errors++;
      $display("ERROR cannot open %s", path);
      return;
    end
    if (dump_dir != "") begin
      dump_file = $fopen({dump_dir, "/", base_name(path), ".dump"}, "w");
      if (dump_file == 0) $fatal(1, "cannot write the dump of %s in %s", path, dump_dir);
      dump_pages.delete();
      dump_accesses.delete();
      dump_checked = 1'b0;
      dump_applied = 1'b0;
      dump_edited = 1'b0;
    end
    mem = new();
    model = new(mem);
    ctx = '0;
    root_ppn.delete();
    root_mode.delete();
    root_id.delete();
    root_gstage.delete();
    named_value.delete();
    line_number = 0;
    file_checks = checks;
    while (!$feof(file)) begin
      line_text = "";
      if ($fgets(line_text, file) == 0) break;
      line_number++;
      split_words(line_text, words);
      run_line(words);
    end
    $fclose(file);
    if (dump_file != 0) begin
      dump_predictions();
      dump_image();
      $fclose(dump_file);
      dump_file = 0;
    end
    $display("%s: %0d checks, %0d errors so far", path, checks - file_checks, errors);
  endtask

  initial begin
    string case_dir;
    string case_list;
    string list_name;
    int list;
    string entry;
    string words[$];
    checks = 0;
    errors = 0;
    cross_checks = 0;
    dump_file = 0;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    if (!$value$plusargs("list=%s", list_name)) list_name = "ref_model.list";
    if (!$value$plusargs("iss_dump=%s", dump_dir)) dump_dir = "";
    case_list = {case_dir, "/", list_name};
    list = $fopen(case_list, "r");
    if (list == 0) $fatal(1, "cannot open %s", case_list);
    while (!$feof(list)) begin
      entry = "";
      if ($fgets(entry, list) == 0) break;
      split_words(entry, words);
      if (words.size() > 0) run_file({case_dir, "/", words[0]});
    end
    $fclose(list);
    $display("%0d checks, %0d cross-checks with zt_perm_check, %0d errors", checks, cross_checks,
             errors);
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors != 0) $fatal(1, "reference model self-test failed");
    $display("PASS tb_ref_model");
    $finish;
  end

endmodule
