// Prefetcher testbench

module tb_pref #(
    parameter int unsigned WALK_CTX = 8
);
  import zt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned STREAMS = 8;
  localparam int unsigned CONTEXTS = 12;

  typedef logic [VPN_W-1:0] vpn_t;

  // One stream as the specification describes it
  typedef struct {
    bit valid;
    bit virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    vpn_t last;
    int stride;
    int confidence;
    vpn_t next;
    int ahead;
  } model_stream_t;

  // One context the demand generator walks through
  typedef struct {
    bit virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    vpn_t vpn;
    int stride;
  } context_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zt_pref_cfg_t pref_cfg;
  logic pwr_pref_cancel = 1'b0;
  zt_ctx_t core_pref_ctx = '0;
  zt_pref_train_t l2_pref_train = '0;
  zt_pref_req_t pref_l2_req;
  logic l2_pref_ready = 1'b0;
  zt_fence_req_t fence_ptw_kill = '0;
  logic ptw_mem_arvalid = 1'b0;
  logic mem_ptw_arready = 1'b0;
  logic mem_ptw_rvalid = 1'b0;
  logic ptw_mem_rready = 1'b0;
  logic [1:0] pref_throttle;

  zt_pref #(
      .WALK_CTX(WALK_CTX)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pref_cfg       (pref_cfg),
      .pwr_pref_cancel(pwr_pref_cancel),
      .core_pref_ctx  (core_pref_ctx),
      .l2_pref_train  (l2_pref_train),
      .pref_l2_req    (pref_l2_req),
      .l2_pref_ready  (l2_pref_ready),
      .fence_ptw_kill (fence_ptw_kill),
      .ptw_mem_arvalid(ptw_mem_arvalid),
      .mem_ptw_arready(mem_ptw_arready),
      .ptw_mem_awvalid(1'b0),
      .mem_ptw_awready(1'b0),
      .mem_ptw_rvalid (mem_ptw_rvalid),
      .ptw_mem_rready (ptw_mem_rready),
      .pref_throttle  (pref_throttle)
  );

  always #5 clk = ~clk;

  // knobs
  string test_name;
  int ready_rate;
  int read_rate;
  int return_rate;

  // testbench state
  int cycle;
  int errors;
  int requests;
  int trained;
  int fences;
  int covered_held;
  int back_to_back;
  int reads;
  vpn_t prefetched[$];
  context_t contexts[CONTEXTS];
  int request_cycles[$];
  int event_cycles[$];
  bit napot_only;

  // stream model
  model_stream_t model[STREAMS];
  int model_alloc_turn;
  logic previous_valid;
  logic previous_ready;
  logic [1:0] previous_level;
  bit evicted_valid;
  zt_pref_train_t pending;
  bit evicted_virt;
  zt_vmid_t evicted_vmid;
  zt_asid_t evicted_asid;

  // throttle model
  int model_level;
  int model_count;
  int model_busy;
  int model_useful;
  int model_useless;
  int model_score_high;
  int model_score_low;
  int model_reads;
  int level_entered[4];
  int level_left[4];
  int raised_idle;
  int raised_accurate;
  int lowered_busy;
  int lowered_inaccurate;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int degree_of(input int level);
    return (level == 3) ? 4 : level;
  endfunction

  function automatic bit halted();
    return !pref_cfg.enable || pwr_pref_cancel;
  endfunction

  function automatic bit fence_covers(input bit virt, input zt_vmid_t vmid, input zt_asid_t asid);
    zt_fence_t fence;
    fence = fence_ptw_kill.fence;
    if (!fence_ptw_kill.valid) return 1'b0;
    unique case (fence.kind)
      FENCE_SFENCE_VMA: return !virt && (!fence.has_asid || asid == fence.asid);
      FENCE_HFENCE_VVMA: return virt && vmid == fence.vmid && (!fence.has_asid || asid == fence.asid);
      FENCE_HFENCE_GVMA: return virt && (!fence.has_vmid || vmid == fence.vmid);
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit ctx_allows(input model_stream_t stream);
    if (stream.virt) return core_pref_ctx.vsatp.asid == stream.asid &&
          core_pref_ctx.hgatp.vmid == stream.vmid;
    return core_pref_ctx.satp.asid == stream.asid && stream.vmid == '0;
  endfunction

  function automatic void model_reset();
    foreach (model[i]) model[i].valid = 1'b0;
    model_alloc_turn = 0;
    previous_valid = 1'b0;
    pending = '0;
    previous_ready = 1'b0;
    previous_level = '0;
    evicted_valid = 1'b0;
    model_level = 0;
    model_count = 0;
    model_busy = 0;
    model_useful = 0;
    model_useless = 0;
    model_score_high = 0;
    model_score_low = 0;
    model_reads = 0;
    prefetched.delete();
  endfunction

  // A new request must be the next page of a confident stream of its context
  function automatic void model_request();
    int index;
    zt_asid_t asid;
    zt_vmid_t vmid;
    asid = pref_l2_req.virt ? pref_l2_req.ctx.vsatp.asid : pref_l2_req.ctx.satp.asid;
    vmid = pref_l2_req.virt ? pref_l2_req.ctx.hgatp.vmid : '0;
    index = -1;
    foreach (model[i]) begin
      if (model[i].valid && model[i].virt == pref_l2_req.virt && model[i].vmid == vmid &&
          model[i].asid == asid) index = i;
    end
    requests++;
    if (index < 0) begin
      // the DUT may load from a stream in the cycle that stream is replaced
      if (!(evicted_valid && evicted_virt == pref_l2_req.virt && evicted_vmid == vmid &&
            evicted_asid == asid)) fail($sformatf("prefetch of %h for a context without a stream",
                                                 pref_l2_req.vpn));
      return;
    end
    if (model[index].confidence == 0) fail("prefetch from a stream whose stride has not repeated");
    if (pref_l2_req.vpn != model[index].next) begin
      fail($sformatf("prefetch of %h, expected %h (stream %0d stride %0d)", pref_l2_req.vpn,
                     model[index].next, index, model[index].stride));
    end
    if (model[index].ahead >= degree_of(int'(previous_level))) begin
      fail($sformatf("stream %0d prefetched %0d ahead at level %0d", index, model[index].ahead + 1,
                     previous_level));
    end
    model[index].next = model[index].next + vpn_t'(model[index].stride);
    model[index].ahead++;
    prefetched.push_back(pref_l2_req.vpn);
    if (prefetched.size() > 64) void'(prefetched.pop_front());
  endfunction

  function automatic void model_train(input zt_pref_train_t report);
    int index;
    int free_index;
    vpn_t delta;
    bit fits;
    bit same;
    int steps;
    evicted_valid = 1'b0;
    if (!report.valid || halted() || fence_covers(report.virt, report.vmid, report.asid)) return;
    trained++;
    index = -1;
    free_index = -1;
    foreach (model[i]) begin
      if (model[i].valid && model[i].virt == report.virt &&
          model[i].vmid == report.vmid && model[i].asid == report.asid) index = i;
      if (!model[i].valid && free_index < 0) free_index = i;
    end
    if (index < 0) begin
      if (!report.demand_miss) return;
      if (free_index < 0) begin
        free_index = model_alloc_turn;
        model_alloc_turn = (model_alloc_turn + 1) % STREAMS;
        evicted_valid = 1'b1;
        evicted_virt = model[free_index].virt;
        evicted_vmid = model[free_index].vmid;
        evicted_asid = model[free_index].asid;
      end
      model[free_index] = '{
          valid: 1'b1,
          virt: report.virt,
          vmid: report.vmid,
          asid: report.asid,
          last: report.vpn,
          stride: 0,
          confidence: 0,
          next: report.vpn,
          ahead: 0
      };
      return;
    end
    delta = report.vpn - model[index].last;
    fits = ($signed(delta) >= -32768) && ($signed(delta) <= 32767);
    steps = 0;
    if (model[index].stride != 0) begin
      for (int k = model[index].ahead + 1; k >= 1; k--) begin
        if ($signed(delta) == longint'(k) * longint'(model[index].stride)) steps = k;
      end
    end
    same = steps != 0;
    if (same && (report.demand_miss || model[index].confidence > 0)) begin
      if (model[index].confidence < 3) model[index].confidence++;
      model[index].last = report.vpn;
      if (model[index].ahead >= steps) begin
        model[index].ahead -= steps;
      end else begin
        model[index].ahead = 0;
        model[index].next = report.vpn + vpn_t'(model[index].stride);
      end
    end else if (report.demand_miss && delta != 0) begin
      if (model[index].confidence > 0) model[index].confidence--;
      else model[index].stride = fits ? int'($signed(delta)) : 0;
      model[index].last = report.vpn;
      model[index].ahead = 0;
      model[index].next = report.vpn + vpn_t'(model[index].stride);
    end
  endfunction

  // Level at the end of an interval, from the interval's counts
  // Each event is weighed with the thresholds in force in its own cycle, as specified.
  function automatic void model_throttle();
    bit interval_end;
    bit busy;
    bit feedback;
    bit accurate;
    bit inaccurate;
    int total;
    int level_before;
    if (!pref_cfg.enable) begin
      model_level = 0;
      model_count = 0;
      model_busy = 0;
      model_useful = 0;
      model_useless = 0;
      model_score_high = 0;
      model_score_low = 0;
      return;
    end
    if (l2_pref_train.valid && l2_pref_train.useful) begin
      model_useful++;
      model_score_high += 256 - int'(pref_cfg.accuracy_high);
      model_score_low += 256 - int'(pref_cfg.accuracy_low);
    end
    if (l2_pref_train.valid && l2_pref_train.useless) begin
      model_useless++;
      model_score_high -= int'(pref_cfg.accuracy_high);
      model_score_low -= int'(pref_cfg.accuracy_low);
    end
    if (model_reads >= int'(pref_cfg.reads_high)) model_busy++;
    interval_end = (pref_cfg.interval == 0) || (model_count >= int'(pref_cfg.interval) - 1);
    if (!interval_end) begin
      model_count++;
      return;
    end
    total = model_useful + model_useless;
    feedback = total > 0;
    accurate = model_score_high >= 0;
    inaccurate = model_score_low < 0;
    busy = 2 * model_busy > int'(pref_cfg.interval);
    level_before = model_level;
    if (busy || (feedback && inaccurate)) begin
      if (model_level > 0) model_level--;
      if (model_level != level_before) begin
        if (busy) lowered_busy++;
        else lowered_inaccurate++;
      end
    end else if (!feedback || accurate) begin
      if (model_level < 3) model_level++;
      if (model_level != level_before) begin
        if (feedback) raised_accurate++;
        else raised_idle++;
      end
    end
    if (model_level != level_before) begin
      level_left[level_before]++;
      level_entered[model_level]++;
    end
    model_count = 0;
    model_busy = 0;
    model_useful = 0;
    model_useless = 0;
    model_score_high = 0;
    model_score_low = 0;
  endfunction

  // Check and step the models on the signals of the cycle that ends here
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit fresh;
      if (32'(pref_throttle) != model_level) begin
        fail($sformatf("throttle level %0d, expected %0d", pref_throttle, model_level));
      end
      if (l2_pref_ready && !pref_l2_req.valid) fail("ready without a request");
      if (pref_l2_req.valid && halted()) fail("prefetch request while disabled or draining");

      // requests become visible the cycle after they are loaded
      fresh = pref_l2_req.valid && (!previous_valid || previous_ready);
      if (fresh) model_request();
      if (fresh) request_cycles.push_back(cycle);
      if (l2_pref_train.valid && (l2_pref_train.demand_miss || l2_pref_train.pref_hit)) begin
        event_cycles.push_back(cycle);
      end
      if (fresh && napot_only && pref_l2_req.vpn[3:0] != 4'd0) begin
        fail($sformatf("prefetch of %h inside a 64 KiB page", pref_l2_req.vpn));
      end

      // fence start, with the held request of a covered context
      if (fence_ptw_kill.valid) begin
        zt_asid_t asid;
        zt_vmid_t vmid;
        fences++;
        if (previous_valid && !previous_ready) covered_held++;
        asid = pref_l2_req.virt ? pref_l2_req.ctx.vsatp.asid : pref_l2_req.ctx.satp.asid;
        vmid = pref_l2_req.virt ? pref_l2_req.ctx.hgatp.vmid : '0;
        if (pref_l2_req.valid && fence_covers(pref_l2_req.virt, vmid, asid)) begin
          fail("prefetch request for a fenced context in the fence's start cycle");
        end
        foreach (model[i]) begin
          if (model[i].valid && fence_covers(model[i].virt, model[i].vmid, model[i].asid)) begin
            model[i].valid = 1'b0;
          end
        end
      end

      // train one cycle after the report, dropping it on a fence or halt in either cycle
      if (pending.valid && l2_pref_train.valid && pending.virt == l2_pref_train.virt &&
          pending.vmid == l2_pref_train.vmid && pending.asid == l2_pref_train.asid) back_to_back++;
      model_train(pending);
      pending = l2_pref_train;
      pending.valid = l2_pref_train.valid && (l2_pref_train.demand_miss || l2_pref_train.pref_hit) &&
          !halted() && !fence_covers(l2_pref_train.virt, l2_pref_train.vmid, l2_pref_train.asid);
      if (halted()) begin
        foreach (model[i]) model[i].valid = 1'b0;
      end
      model_throttle();

      if (ptw_mem_arvalid && mem_ptw_arready) begin
        model_reads++;
        reads++;
      end
      if (mem_ptw_rvalid && ptw_mem_rready) model_reads--;
      previous_valid = pref_l2_req.valid;
      previous_ready = l2_pref_ready;
      previous_level = pref_throttle;
    end
  end

  // Act as the L2 and the walker's read port
  always @(negedge clk) begin
    #1;
    l2_pref_ready = pref_l2_req.valid && ($urandom_range(99) < ready_rate);
    ptw_mem_arvalid = (model_reads < int'(WALK_CTX)) && ($urandom_range(99) < read_rate);
    mem_ptw_arready = ptw_mem_arvalid ? ($urandom_range(3) != 0) : 1'($urandom_range(1));
    mem_ptw_rvalid = (model_reads > 0) && ($urandom_range(99) < return_rate);
    ptw_mem_rready = mem_ptw_rvalid ? ($urandom_range(3) != 0) : 1'($urandom_range(1));
  end

  // Drive one training event in the next cycle
  task automatic train(input bit demand, input int context_index, input vpn_t vpn,
                       input bit useful = 0, input bit useless = 0);
    @(negedge clk);
    l2_pref_train = '0;
    l2_pref_train.valid = 1'b1;
    l2_pref_train.demand_miss = demand;
    l2_pref_train.pref_hit = !demand;
    l2_pref_train.useful = useful;
    l2_pref_train.useless = useless;
    l2_pref_train.vpn = vpn;
    l2_pref_train.virt = contexts[context_index].virt;
    l2_pref_train.vmid = contexts[context_index].vmid;
    l2_pref_train.asid = contexts[context_index].asid;
    @(negedge clk);
    l2_pref_train = '0;
  endtask

  // Feedback only, with a VPN that matches no stream's next page
  task automatic feedback(input bit useful, input bit useless);
    @(negedge clk);
    l2_pref_train = '0;
    l2_pref_train.valid = 1'b1;
    l2_pref_train.useful = useful;
    l2_pref_train.useless = useless;
    @(negedge clk);
    l2_pref_train = '0;
  endtask

  // Point the core's context at a stream's context
  task automatic select_context(input int context_index);
    @(negedge clk);
    if (contexts[context_index].virt) begin
      core_pref_ctx.vsatp.asid = contexts[context_index].asid;
      core_pref_ctx.hgatp.vmid = contexts[context_index].vmid;
    end else begin
      core_pref_ctx.satp.asid = contexts[context_index].asid;
    end
  endtask

  task automatic fence_start(input zt_fence_t fence);
    @(negedge clk);
    fence_ptw_kill = '{valid: 1'b1, fence: fence};
    @(negedge clk);
    fence_ptw_kill = '0;
  endtask

  function automatic zt_fence_t random_fence();
    zt_fence_t fence;
    int pick;
    pick = $urandom_range(CONTEXTS - 1);
    fence = '0;
    fence.kind = zt_fence_kind_e'($urandom_range(3));
    fence.has_addr = 1'($urandom_range(1));
    fence.addr = 64'($urandom) << 12;
    fence.has_asid = 1'($urandom_range(1));
    fence.asid = contexts[pick].asid;
    fence.has_vmid = 1'($urandom_range(1));
    fence.vmid = contexts[pick].vmid;
    return fence;
  endfunction

  // After a quiet spell every confident stream of the current context is degree pages ahead
  task automatic check_ahead(input string where);
    l2_pref_train = '0;
    repeat (40) @(negedge clk);
    foreach (model[i]) begin
      if (model[i].valid && model[i].confidence > 0 && ctx_allows(model[i]) && !halted() &&
          model[i].ahead != degree_of(int'(pref_throttle))) begin
        fail($sformatf("%s: stream %0d is %0d ahead at level %0d, expected %0d", where, i,
                       model[i].ahead, pref_throttle, degree_of(int'(pref_throttle))));
      end
    end
  endtask

  // Walk a context's demand stream: misses on new pages, hits on prefetched ones, and now and
  // then the eviction of the oldest prefetched page
  task automatic demand_step(input int context_index);
    vpn_t vpn;
    int found;
    bit evict;
    contexts[context_index].vpn = contexts[context_index].vpn + vpn_t'(contexts[context_index].stride);
    vpn = contexts[context_index].vpn;
    found = -1;
    foreach (prefetched[i]) if (prefetched[i] == vpn) found = i;
    if (found >= 0) prefetched.delete(found);
    evict = (prefetched.size() > 0) && ($urandom_range(9) == 0);
    if (evict) void'(prefetched.pop_front());
    train(found < 0, context_index, vpn, found >= 0, evict);
  endtask

  // Drive one demand step of a context in the next cycle, and leave it there for the next one
  task automatic burst_step(input int context_index);
    vpn_t vpn;
    int found;
    contexts[context_index].vpn = contexts[context_index].vpn + vpn_t'(contexts[context_index].stride);
    vpn = contexts[context_index].vpn;
    found = -1;
    foreach (prefetched[i]) if (prefetched[i] == vpn) found = i;
    if (found >= 0) prefetched.delete(found);
    @(negedge clk);
    l2_pref_train = '0;
    l2_pref_train.valid = 1'b1;
    l2_pref_train.demand_miss = found < 0;
    l2_pref_train.pref_hit = found >= 0;
    l2_pref_train.useful = found >= 0;
    l2_pref_train.vpn = vpn;
    l2_pref_train.virt = contexts[context_index].virt;
    l2_pref_train.vmid = contexts[context_index].vmid;
    l2_pref_train.asid = contexts[context_index].asid;
  endtask

  // Hold the level where it is: accuracy between the thresholds in every interval
  task automatic hold_level_settings();
    @(negedge clk);
    pref_cfg.accuracy_high = 8'd255;
    pref_cfg.accuracy_low = 8'd0;
    pref_cfg.reads_high = 8'd255;
  endtask

  task automatic reach_level(input int level);
    @(negedge clk);
    pref_cfg.interval = 16'd16;
    pref_cfg.accuracy_high = 8'd192;
    pref_cfg.accuracy_low = 8'd64;
    pref_cfg.reads_high = 8'd255;
    while (int'(pref_throttle) < level) begin
      @(negedge clk);
    end
    if (level < 3) begin
      // one useless prefetch in each interval keeps the accuracy at 0, under both thresholds
      pref_cfg.accuracy_low = 8'd0;
      pref_cfg.accuracy_high = 8'd255;
    end
    // a very long interval keeps the level while the streams are checked
    @(negedge clk);
    feedback(1'b1, 1'b1);
    pref_cfg.interval = 16'hFFFF;
    repeat (20) @(negedge clk);
    if (int'(pref_throttle) != level) fail($sformatf("level %0d, expected %0d", pref_throttle, level));
  endtask

  task automatic setup_contexts();
    foreach (contexts[i]) begin
      contexts[i].virt = (i % 3 == 2);
      contexts[i].vmid = contexts[i].virt ? VMID_W'(i % 4 + 1) : '0;
      contexts[i].asid = ASID_W'(i * 17 + 3);
      contexts[i].vpn = vpn_t'({$urandom, $urandom}) & 38'h3F_FFFF_F000;
      contexts[i].stride = (i % 4 == 0) ? 1 : (i % 4 == 1) ? -1 : (i % 4 == 2) ? 3 : 512;
    end
  endtask

  // Training and stride detection with back-pressure
  task automatic test_train();
    reach_level(3);
    $display("train: three misses make a stream confident");
    for (int c = 0; c < 4; c++) begin
      select_context(c);
      for (int n = 0; n < 3; n++) train(1'b1, c, contexts[c].vpn + vpn_t'(n * contexts[c].stride));
      contexts[c].vpn = contexts[c].vpn + vpn_t'(2 * contexts[c].stride);
      check_ahead("train");
    end
    $display("train: a break in the stride retrains");
    train(1'b1, 3, contexts[3].vpn + vpn_t'(7));
    train(1'b1, 3, contexts[3].vpn + vpn_t'(14));
    check_ahead("retrain");
    $display("train: demand streams in every context");
    for (int step = 0; step < 3000; step++) begin
      int c;
      c = $urandom_range(CONTEXTS - 1);
      if ($urandom_range(15) == 0) select_context($urandom_range(CONTEXTS - 1));
      // skip a page now and then, as when a demand miss merges into a prefetch MSHR
      if ($urandom_range(7) == 0) begin
        contexts[c].vpn = contexts[c].vpn + vpn_t'(contexts[c].stride * $urandom_range(1, 4));
      end
      demand_step(c);
    end
    check_ahead("streams");
  endtask

  // Degree at each level, and the advance on a hit to a prefetched entry
  task automatic test_degree();
    for (int level = 3; level >= 0; level--) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      reach_level(level);
      $display("degree: level %0d", level);
      for (int c = 0; c < 6; c++) begin
        select_context(c);
        for (int n = 0; n < 3; n++) train(1'b1, c, contexts[c].vpn + vpn_t'(n * contexts[c].stride));
        contexts[c].vpn = contexts[c].vpn + vpn_t'(2 * contexts[c].stride);
        check_ahead($sformatf("level %0d", level));
        for (int n = 0; n < 5; n++) begin
          demand_step(c);
          check_ahead($sformatf("level %0d advance", level));
        end
      end
    end
  endtask

  // Fences drop covered streams and the held request
  task automatic test_fence();
    reach_level(3);
    for (int round = 0; round < 300; round++) begin
      int c;
      c = $urandom_range(CONTEXTS - 1);
      select_context(c);
      repeat ($urandom_range(1, 6)) demand_step(c);
      if ($urandom_range(3) == 0) begin
        fork
          fence_start(random_fence());
          if ($urandom_range(1)) demand_step($urandom_range(CONTEXTS - 1));
        join
      end
    end
    check_ahead("fence");
    $display("fence: %0d fence starts, %0d with a request held", fences, covered_held);
    if (covered_held == 0) fail("no fence started while a request was held");
  endtask

  // A fence that covers a stream's context, of a kind chosen by round
  function automatic zt_fence_t covering_fence(input int context_index, input int round);
    zt_fence_t fence;
    fence = '0;
    fence.has_addr = 1'(round % 2);
    fence.addr = 64'($urandom) << 12;
    fence.asid = contexts[context_index].asid;
    fence.vmid = contexts[context_index].vmid;
    unique case (round % 3)
      0: begin
        fence.kind = contexts[context_index].virt ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
        fence.has_asid = 1'b1;
      end
      1: begin
        fence.kind = contexts[context_index].virt ? FENCE_HFENCE_GVMA : FENCE_SFENCE_VMA;
        fence.has_vmid = 1'b1;
      end
      default: fence.kind = FENCE_FLUSH_ALL;
    endcase
    return fence;
  endfunction

  // Slot of the valid stream of a context, or -1
  function automatic int dut_slot(input int context_index);
    int slot;
    slot = -1;
    for (int i = 0; i < STREAMS; i++) begin
      if (u_dut.stream_valid_q[i] && u_dut.streams_q[i].virt == contexts[context_index].virt &&
          u_dut.streams_q[i].vmid == contexts[context_index].vmid &&
          u_dut.streams_q[i].asid == contexts[context_index].asid) slot = i;
    end
    return slot;
  endfunction

  function automatic bit request_of(input int context_index);
    zt_asid_t asid;
    zt_vmid_t vmid;
    asid = pref_l2_req.virt ? pref_l2_req.ctx.vsatp.asid : pref_l2_req.ctx.satp.asid;
    vmid = pref_l2_req.virt ? pref_l2_req.ctx.hgatp.vmid : '0;
    return pref_l2_req.valid && pref_l2_req.virt == contexts[context_index].virt &&
        vmid == contexts[context_index].vmid && asid == contexts[context_index].asid;
  endfunction

  // A covering fence starts at every cycle around a confident stream's prefetches, so that in
  // some rounds the stream is ready to issue in the start cycle. No prefetch may be loaded in the
  // start cycle, the stream must not be picked in the next cycle, where the registered match
  // applies, none of its prefetches may be offered from the start cycle on, and the stream must
  // be gone two cycles after the start.
  task automatic test_fence_issue();
    int races;
    int rounds;
    ready_rate = 100;
    reach_level(3);
    races = 0;
    rounds = 0;
    for (int offset = 0; offset < 18; offset++) begin
      $display("[%0d] fence_issue: fences %0d cycles after the third miss, %0d races so far", cycle,
               offset, races);
      for (int kind = 0; kind < 3; kind++) begin
        int c;
        int slot;
        zt_fence_t fence;
        c = (offset + kind) % 6;
        fence = covering_fence(c, kind);
        select_context(c);
        for (int n = 0; n < 3; n++) begin
          train(1'b1, c, contexts[c].vpn + vpn_t'(n * contexts[c].stride));
        end
        contexts[c].vpn = contexts[c].vpn + vpn_t'(64 * contexts[c].stride);
        repeat (offset) @(negedge clk);

        // start the fence and look at the stream in the start cycle
        fence_ptw_kill = '{valid: 1'b1, fence: fence};
        #2;
        slot = dut_slot(c);
        rounds++;
        if (slot < 0) begin
          fail($sformatf("fence_issue: no stream of context %0d at offset %0d", c, offset));
        end else if (u_dut.streams_q[slot].confidence != '0 &&
                     u_dut.streams_q[slot].ahead < u_dut.degree && u_dut.step_ready_q[slot] &&
                     u_dut.context_match_q[slot] && u_dut.issue_load) begin
          races++;
        end
        if (u_dut.issue_valid) fail("fence_issue: a prefetch was picked in the fence's start cycle");
        if (request_of(c)) fail("fence_issue: a covered prefetch was offered in the start cycle");

        // the registered match applies in the next cycle
        @(negedge clk);
        fence_ptw_kill = '0;
        #2;
        if (slot >= 0 && u_dut.issue_valid && u_dut.issue_index == 3'(slot)) begin
          fail($sformatf("fence_issue: stream %0d picked in the cycle after the start", slot));
        end
        if (request_of(c)) fail("fence_issue: a covered prefetch was offered after the start");
        @(negedge clk);
        #2;
        if (dut_slot(c) >= 0) fail("fence_issue: the covered stream outlived the fence");
        repeat (12) begin
          if (request_of(c)) fail("fence_issue: a covered prefetch was offered after the start");
          @(negedge clk);
          #2;
        end
      end
    end
    $display("fence_issue: %0d rounds, %0d with the stream ready to issue in the start cycle",
             rounds, races);
    if (races < 4) fail($sformatf("fence_issue: only %0d rounds met a ready stream", races));
  endtask

  // Reports of one or two contexts in consecutive cycles
  task automatic test_burst();
    reach_level(3);
    for (int round = 0; round < 300; round++) begin
      int c;
      int other;
      c = $urandom_range(CONTEXTS - 1);
      other = $urandom_range(CONTEXTS - 1);
      select_context(c);
      repeat ($urandom_range(2, 8)) begin
        if ($urandom_range(4) == 0) begin
          contexts[c].vpn = contexts[c].vpn + vpn_t'($urandom_range(1, 40));
        end
        if ($urandom_range(3) == 0) burst_step(other);
        else burst_step(c);
      end
      if ($urandom_range(5) == 0) begin
        fork
          fence_start(random_fence());
          burst_step(c);
        join
      end
      @(negedge clk);
      l2_pref_train = '0;
      repeat ($urandom_range(0, 4)) @(negedge clk);
    end
    check_ahead("burst");
    $display("burst: %0d reports right after one of the same context", back_to_back);
    if (back_to_back == 0) fail("no two reports of one context in consecutive cycles");
  endtask

  // Streams over 64 KiB pages, where the L2 reports one event per 64 KiB page: every prefetch is
  // for the base of a 64 KiB page
  task automatic test_napot();
    reach_level(3);
    napot_only = 1'b1;
    for (int c = 0; c < 6; c++) begin
      contexts[c].stride = (c % 3 == 0) ? 16 : (c % 3 == 1) ? -16 : 32;
      $display("napot: context %0d, a stream over 64 KiB pages at a stride of %0d 4 KiB pages", c,
               contexts[c].stride);
      select_context(c);
      for (int n = 0; n < 3; n++) train(1'b1, c, contexts[c].vpn + vpn_t'(n * contexts[c].stride));
      contexts[c].vpn = contexts[c].vpn + vpn_t'(2 * contexts[c].stride);
      check_ahead("napot");
      for (int n = 0; n < 20; n++) demand_step(c);
      check_ahead("napot advance");
    end
    napot_only = 1'b0;
    $display("napot: %0d prefetches", requests);
    if (requests < 6 * 4) fail($sformatf("napot: %0d prefetches, expected at least 24", requests));
  endtask

  // Cycles from the event that sets a stream's next VPN to its prefetches, with the L2 taking
  // every prefetch at once: the first five cycles after the event, then one every three cycles
  task automatic test_step_timing();
    int event_cycle;
    ready_rate = 100;
    reach_level(3);
    select_context(0);
    contexts[0].stride = 16;
    $display("step_timing: three misses at a stride of 16, level 3");
    for (int n = 0; n < 3; n++) train(1'b1, 0, contexts[0].vpn + vpn_t'(n * contexts[0].stride));
    event_cycle = event_cycles[event_cycles.size()-1];
    request_cycles.delete();
    repeat (40) @(negedge clk);
    foreach (request_cycles[i]) begin
      $display("step_timing: prefetch %0d offered %0d cycles after the event", i,
               request_cycles[i] - event_cycle);
    end
    if (request_cycles.size() != 4) begin
      fail($sformatf("step_timing: %0d prefetches, expected 4", request_cycles.size()));
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (request_cycles[i] - event_cycle != 5 + 3 * i) begin
          fail($sformatf("step_timing: prefetch %0d offered after %0d cycles, expected %0d", i,
                         request_cycles[i] - event_cycle, 5 + 3 * i));
        end
      end
    end
  endtask

  // Drive two demand misses of one context in consecutive cycles
  task automatic train_pair(input int context_index, input vpn_t first, input vpn_t second);
    @(negedge clk);
    l2_pref_train = '0;
    l2_pref_train.valid = 1'b1;
    l2_pref_train.demand_miss = 1'b1;
    l2_pref_train.vpn = first;
    l2_pref_train.virt = contexts[context_index].virt;
    l2_pref_train.vmid = contexts[context_index].vmid;
    l2_pref_train.asid = contexts[context_index].asid;
    @(negedge clk);
    l2_pref_train.vpn = second;
    @(negedge clk);
    l2_pref_train = '0;
  endtask

  // Drop every stream and select a context, so that a case starts from an empty stream
  task automatic fresh_context(input int index, output int c);
    zt_fence_t flush;
    c = index % CONTEXTS;
    flush = '0;
    flush.kind = FENCE_FLUSH_ALL;
    fence_start(flush);
    select_context(c);
  endtask

  // Train a confident stream on three spaced misses and give its last page
  task automatic train_three(input int c, input int stride, input string what, output vpn_t last);
    last = contexts[c].vpn;
    for (int n = 0; n < 3; n++) train(1'b1, c, last + vpn_t'(n * stride));
    last = last + vpn_t'(2 * stride);
    check_ahead(what);
  endtask

  // Strides near the ends of the 16-bit stride range. The second and third misses are spaced
  // (pairing 0), in consecutive cycles (1), or in consecutive cycles with the third distance
  // equal to the low 16 bits of the second as a signed value (2). A distance that does not fit
  // in 16 bits leaves the stride at 0, also for the event that follows it in the next cycle.
  task automatic far_case(input int index, input int stride, input int skip_max,
                          input int pairing);
    int c;
    int second;
    int start_requests;
    bit fits;
    string fit_text;
    vpn_t start;
    fits = (stride >= -32768) && (stride <= 32767);
    fit_text = fits ? "fits in" : "does not fit in";
    second = (pairing == 2) ? int'($signed(stride[15:0])) : stride;
    fresh_context(index, c);
    contexts[c].stride = stride;
    start = contexts[c].vpn;
    start_requests = requests;

    // Train on three misses, then walk on with gaps of up to skip_max strides
    train(1'b1, c, start);
    if (pairing == 0) begin
      train(1'b1, c, start + vpn_t'(stride));
      train(1'b1, c, start + vpn_t'(stride + second));
    end else begin
      train_pair(c, start + vpn_t'(stride), start + vpn_t'(stride + second));
    end
    contexts[c].vpn = start + vpn_t'(stride + second);
    check_ahead($sformatf("far stride %0d, pairing %0d", stride, pairing));
    for (int n = 0; n < 8; n++) begin
      int gap;
      gap = $urandom_range(1, skip_max);
      contexts[c].vpn = contexts[c].vpn + vpn_t'((gap - 1) * stride);
      demand_step(c);
    end
    check_ahead($sformatf("far stride %0d, pairing %0d, gaps up to %0d", stride, pairing,
                          skip_max));

    $display("far: stride %0d, which %s 16 bits, pairing %0d, gaps up to %0d strides, %0d prefetches",
             stride, fit_text, pairing, skip_max, requests - start_requests);
    if (fits && requests - start_requests < 4) begin
      fail($sformatf("far: stride %0d gave %0d prefetches, expected at least 4", stride,
                     requests - start_requests));
    end
    if (!fits && requests != start_requests) begin
      fail($sformatf("far: stride %0d does not fit in 16 bits and gave %0d prefetches", stride,
                     requests - start_requests));
    end
  endtask

  // Misses that jump a fixed distance from a confident stream that is four pages ahead. A jump
  // of five strides still matches, and a jump that differs from five strides by 2^19 does not.
  task automatic far_jump(input int index, input int stride, input int distance);
    int c;
    int start_requests;
    vpn_t last;
    fresh_context(index, c);
    start_requests = requests;
    train_three(c, stride, $sformatf("jump stride %0d", stride), last);

    // Jump four times, each after the stream has caught up
    for (int n = 0; n < 4; n++) begin
      last = last + vpn_t'(distance);
      train(1'b1, c, last);
      check_ahead($sformatf("jump stride %0d, distance %0d", stride, distance));
    end
    contexts[c].vpn = last;
    $display("far: jumps of %0d pages from a stream at stride %0d, %0d prefetches", distance,
             stride, requests - start_requests);
  endtask

  // Drive one event of a context in the next cycle, and leave it there for the next one
  task automatic hold_event(input bit demand, input int context_index, input vpn_t vpn);
    @(negedge clk);
    l2_pref_train = '0;
    l2_pref_train.valid = 1'b1;
    l2_pref_train.demand_miss = demand;
    l2_pref_train.pref_hit = !demand;
    l2_pref_train.vpn = vpn;
    l2_pref_train.virt = contexts[context_index].virt;
    l2_pref_train.vmid = contexts[context_index].vmid;
    l2_pref_train.asid = contexts[context_index].asid;
  endtask

  // A confident stream four pages ahead takes a demand miss on its last page, which changes
  // nothing, and in the next cycle a miss far_distance pages on from the last page
  task automatic far_still_pair(input int index, input int stride, input int far_distance);
    int c;
    vpn_t last;
    fresh_context(index, c);
    train_three(c, stride, "still pair", last);
    hold_event(1'b1, c, last);
    hold_event(1'b1, c, last + vpn_t'(far_distance));
    @(negedge clk);
    l2_pref_train = '0;
    check_ahead($sformatf("stride %0d, a miss on the last page, then one %0d pages on", stride,
                          far_distance));
    contexts[c].vpn = last + vpn_t'(far_distance);
    $display("far: stride %0d, a miss on the last page, then one %0d pages on", stride,
             far_distance);
  endtask

  // Model stream of a context, or -1
  function automatic int stream_of(input int context_index);
    foreach (model[i]) begin
      if (model[i].valid && model[i].virt == contexts[context_index].virt &&
          model[i].vmid == contexts[context_index].vmid &&
          model[i].asid == contexts[context_index].asid) return i;
    end
    return -1;
  endfunction

  // A confident stream at a large stride takes an event and, in the next cycle, a far event
  // measured from the stream's last page or from the first event's page. The first event
  // leaves the stream alone, advances it, or retrains it.
  task automatic far_pairs(input int index, input int rounds);
    int c;
    int stride;
    int stream;
    string state;
    vpn_t last;
    fresh_context(index, c);
    stride = $urandom_range(20000, 32767);
    if ($urandom_range(1)) stride = -stride;
    train_three(c, stride, "pairs", last);
    for (int round = 0; round < rounds; round++) begin
      vpn_t first;
      vpn_t base;
      int distance;
      int kind;
      bit first_demand;
      kind = $urandom_range(0, 3);
      first_demand = 1'b1;
      case (kind)
        0: first = last;
        1: begin
          first = last - vpn_t'($urandom_range(1, 9));
          first_demand = 1'b0;
        end
        2: first = last + vpn_t'($urandom_range(1, 5) * stride);
        default: first = last + vpn_t'($urandom_range(1, 200000));
      endcase
      base = $urandom_range(1) ? first : last;
      distance = $urandom_range(1, 5) * stride;
      case ($urandom_range(0, 2))
        0: ;
        1: distance = (distance > 0) ? distance - 524288 : distance + 524288;
        default: begin
          distance = $urandom_range(131072, 393216);
          if ($urandom_range(1)) distance = -distance;
        end
      endcase
      stream = stream_of(c);
      state = $sformatf("last page %h, confidence %0d, %0d ahead, next %0d pages from the last",
                        last, model[stream].confidence, model[stream].ahead,
                        int'($signed(model[stream].next - last)));
      hold_event(first_demand, c, first);
      hold_event(1'b1, c, base + vpn_t'(distance));
      @(negedge clk);
      l2_pref_train = '0;
      check_ahead($sformatf("pairs stride %0d, %s, %s event %0d pages from the last, far event %0d pages from the %s",
                            stride, state, first_demand ? "demand" : "prefetch hit",
                            int'($signed(first - last)), distance,
                            (base == first) ? "first event" : "last page"));

      // follow the model's stream, and retrain it when it is no longer confident
      stream = stream_of(c);
      if (stream < 0) begin
        fail("pairs: the stream of a trained context is gone");
        return;
      end
      last = model[stream].last;
      if (model[stream].confidence > 0 && model[stream].stride != 0) begin
        stride = model[stream].stride;
      end else begin
        stride = $urandom_range(20000, 32767);
        if ($urandom_range(1)) stride = -stride;
        for (int n = 1; n < 3; n++) train(1'b1, c, last + vpn_t'(n * stride));
        last = last + vpn_t'(2 * stride);
        check_ahead("pairs retrained");
      end
    end
    $display("far: %0d pairs of events in consecutive cycles on context %0d", rounds, c);
  endtask

  task automatic test_far();
    int strides[$] = '{16384, 20000, 24577, 32767, -16385, -20000, -24577, -32768, 8192, -8193,
                      32768, 40000, 49151, 65535, -32769, -40000, -49152};
    int index;
    reach_level(3);
    index = 0;
    for (int pairing = 0; pairing < 3; pairing++) begin
      foreach (strides[i]) begin
        far_case(index, strides[i], 1, pairing);
        index++;
      end
    end

    // multiples of a stride that cross bit 14 and bit 15 of the distance
    far_case(index, 6000, 5, 0);
    far_case(index + 1, -6000, 5, 1);
    far_case(index + 2, 7000, 5, 0);
    far_case(index + 3, -9000, 4, 1);
    index += 4;

    // jumps of five strides near bit 17 and bit 18 of the distance, and jumps 2^19 away
    far_jump(index, 30000, 150000);
    far_jump(index + 1, 32767, 163835);
    far_jump(index + 2, 26215, 131075);
    far_jump(index + 3, -30000, -150000);
    far_jump(index + 4, -32768, -163840);
    far_jump(index + 5, -30000, 524288 - 150000);
    far_jump(index + 6, -26215, 524288 - 131075);
    far_jump(index + 7, -32768, 524288 - 163840);
    far_jump(index + 8, 30000, 150000 - 524288);
    far_jump(index + 9, 26215, 131075 - 524288);
    index += 10;
    for (int n = 0; n < 12; n++) begin
      int stride;
      int distance;
      stride = $urandom_range(20000, 32767);
      if ($urandom_range(1)) stride = -stride;
      distance = $urandom_range(1, 5) * stride;
      if ($urandom_range(1)) distance = (distance > 0) ? distance - 524288 : distance + 524288;
      far_jump(index + n, stride, distance);
    end
    index += 12;

    // far events right after another event of the stream
    far_still_pair(index, 31215, 5 * 31215);
    far_still_pair(index + 1, 26215, 5 * 26215);
    far_still_pair(index + 2, 32767, 5 * 32767);
    far_still_pair(index + 3, -31215, -5 * 31215);
    far_still_pair(index + 4, -30000, 524288 - 150000);
    far_still_pair(index + 5, -32768, 524288 - 163840);
    far_still_pair(index + 6, 30000, 150000 - 524288);
    index += 7;
    for (int n = 0; n < 6; n++) far_pairs(index + n, 40);
    index += 6;

    // random distances around both bits
    for (int n = 0; n < 30; n++) begin
      int stride;
      stride = $urandom_range(8192, 57344);
      if ($urandom_range(1)) stride = -stride;
      far_case(index + n, stride, $urandom_range(1, 3), $urandom_range(0, 2));
    end
  endtask

  // Levels from accuracy and walker occupancy
  task automatic test_throttle();
    @(negedge clk);
    pref_cfg.interval = 16'd64;
    for (int phase = 0; phase < 60; phase++) begin
      int useful_rate;
      int useless_rate;
      useful_rate = $urandom_range(100);
      useless_rate = $urandom_range(100);
      read_rate = $urandom_range(100);
      return_rate = $urandom_range(10, 100);
      @(negedge clk);
      pref_cfg.reads_high = 8'($urandom_range(1, WALK_CTX + 1));
      pref_cfg.accuracy_high = 8'($urandom_range(128, 255));
      pref_cfg.accuracy_low = 8'($urandom_range(0, 127));
      if ($urandom_range(9) == 0) pref_cfg.interval = 16'($urandom_range(0, 3));
      else pref_cfg.interval = 16'($urandom_range(16, 128));
      repeat ($urandom_range(100, 600)) begin
        @(negedge clk);
        l2_pref_train = '0;
        if ($urandom_range(99) < 50) begin
          l2_pref_train.valid = 1'b1;
          l2_pref_train.useful = ($urandom_range(99) < useful_rate);
          l2_pref_train.useless = ($urandom_range(99) < useless_rate);
        end
      end
    end
    l2_pref_train = '0;
    read_rate = 0;
    return_rate = 100;
    for (int level = 0; level < 4; level++) begin
      $display("throttle: level %0d entered %0d times, left %0d times", level,
               level_entered[level], level_left[level]);
      if (level_entered[level] == 0 || level_left[level] == 0) begin
        fail($sformatf("level %0d was not both entered and left", level));
      end
    end
    $display("throttle: raised %0d without feedback, %0d on accuracy; lowered %0d on reads, %0d on accuracy",
             raised_idle, raised_accurate, lowered_busy, lowered_inaccurate);
    if (raised_idle == 0 || raised_accurate == 0 || lowered_busy == 0 || lowered_inaccurate == 0) begin
      fail("a reason for a level change was never seen");
    end
  endtask

  // Enable bit and drain
  task automatic test_enable();
    reach_level(3);
    for (int round = 0; round < 40; round++) begin
      int c;
      c = $urandom_range(CONTEXTS - 1);
      select_context(c);
      repeat ($urandom_range(3, 12)) demand_step(c);
      @(negedge clk);
      if (round % 2 == 0) pref_cfg.enable = 1'b0;
      else pwr_pref_cancel = 1'b1;
      repeat ($urandom_range(1, 30)) demand_step(c);
      if (pref_throttle != 0 && !pref_cfg.enable) fail("level not 0 while disabled");
      @(negedge clk);
      pref_cfg.enable = 1'b1;
      pwr_pref_cancel = 1'b0;
      if (round % 2 == 0) reach_level(3);
    end
    check_ahead("enable");
  endtask

  // Everything at once, with resets in mid-traffic
  task automatic test_random();
    @(negedge clk);
    pref_cfg.interval = 16'd128;
    for (int round = 0; round < 4000; round++) begin
      int c;
      int pick;
      c = $urandom_range(CONTEXTS - 1);
      pick = $urandom_range(99);
      if (pick < 5) select_context(c);
      else if (pick < 8) fence_start(random_fence());
      else if (pick < 9) begin
        @(negedge clk);
        pwr_pref_cancel = 1'b1;
        repeat ($urandom_range(1, 5)) @(negedge clk);
        pwr_pref_cancel = 1'b0;
      end else if (pick < 10) begin
        @(negedge clk);
        read_rate = $urandom_range(100);
        return_rate = $urandom_range(10, 100);
        pref_cfg.reads_high = 8'($urandom_range(1, WALK_CTX));
      end else if (round % 1000 == 999) begin
        @(negedge clk);
        rst_n = 1'b0;
        $display("reset at cycle %0d", cycle);
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        demand_step(c);
      end else begin
        demand_step(c);
      end
    end
    read_rate = 0;
    return_rate = 100;
    check_ahead("random");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "train";
    pref_cfg = '0;
    pref_cfg.enable = 1'b1;
    pref_cfg.interval = 16'd1024;
    pref_cfg.accuracy_high = 8'd192;
    pref_cfg.accuracy_low = 8'd64;
    pref_cfg.reads_high = 8'd7;
    ready_rate = 60;
    read_rate = 30;
    return_rate = 40;
    setup_contexts();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "train") test_train();
    else if (test_name == "degree") test_degree();
    else if (test_name == "fence") test_fence();
    else if (test_name == "fence_issue") test_fence_issue();
    else if (test_name == "throttle") test_throttle();
    else if (test_name == "enable") test_enable();
    else if (test_name == "random") test_random();
    else if (test_name == "burst") test_burst();
    else if (test_name == "napot") test_napot();
    else if (test_name == "step_timing") test_step_timing();
    else if (test_name == "far") test_far();
    else $fatal(1, "unknown test %s", test_name);

    repeat (20) @(negedge clk);
    $display("tb_pref: %0d requests, %0d training events, %0d fences, %0d walker reads, %0d cycles",
             requests, trained, fences, reads, cycle);
    if (errors == 0) $display("PASS tb_pref %s", test_name);
    else $fatal(1, "FAIL tb_pref %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
