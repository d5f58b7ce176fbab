// Stride prefetcher

module zt_pref
  import zt_pkg::*;
#(
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // settings from the counter bank, and drain
    input zt_pref_cfg_t pref_cfg,
    input logic         pwr_pref_cancel,
    input zt_ctx_t      core_pref_ctx,

    // L2 TLB
    input  zt_pref_train_t l2_pref_train,
    output zt_pref_req_t   pref_l2_req,
    input  logic           l2_pref_ready,

    // fence start
    input zt_fence_req_t fence_ptw_kill,

    // walker read and atomic handshakes
    input logic ptw_mem_arvalid,
    input logic mem_ptw_arready,
    input logic ptw_mem_awvalid,
    input logic mem_ptw_awready,
    input logic mem_ptw_rvalid,
    input logic ptw_mem_rready,

    output logic [1:0] pref_throttle
);

  localparam int unsigned STREAMS = 8;
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned STRIDE_W = 16;
  localparam int unsigned AHEAD_W = 3;
  localparam int unsigned STEPS_MAX = 5;
  localparam int unsigned STEP_W = STRIDE_W + 3;
  localparam int unsigned HIGH_W = VPN_W - STRIDE_W;
  localparam int unsigned DELTA_HIGH_W = VPN_W - STEP_W;
  localparam int unsigned READS_W = $clog2(WALK_CTX + 1);

  // Send no probe when the walker can never start a prefetch walk, because a probe that missed
  // would hold its MSHR with no walk to answer it and the slice would never report idle
  localparam bit PROBE_ENABLE = (WALK_CTX > 2);
  localparam int unsigned SCORE_W = 26;
  localparam logic [1:0] CONFIDENCE_MAX = 2'd3;

  typedef logic signed [STRIDE_W-1:0] stride_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [DELTA_HIGH_W-1:0] delta_high_t;

  // Distance between two VPNs: its low bits, and whether every bit above them is 0 or 1
  typedef struct packed {
    logic high_zero;
    logic high_ones;
    logic [STEP_W-1:0] low;
  } delta_t;

  typedef struct packed {
    logic virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    zt_vpn_t last;
    stride_t stride;
    logic [1:0] confidence;
    zt_vpn_t next;
    logic [AHEAD_W-1:0] ahead;
  } stream_t;

  typedef struct packed {
    zt_vpn_t vpn;
    logic virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    zt_ctx_t ctx;
  } request_t;

  // Prefetches issued ahead of the demand stream at each throttle level
  function automatic logic [AHEAD_W-1:0] level_degree(input logic [1:0] level);
    unique case (level)
      2'd0: return AHEAD_W'(0);
      2'd1: return AHEAD_W'(1);
      2'd2: return AHEAD_W'(2);
      default: return AHEAD_W'(4);
    endcase
  endfunction

  // Add the stride to the low bits and choose the high bits among their increment, decrement
  // and own value. The increment and decrement come from registers, because synthesis turns a
  // select of freshly formed ones back into a carry chain through all 38 bits, which misses the
  // clock.
  function automatic zt_vpn_t vpn_step(input zt_vpn_t vpn, input high_t up, input high_t down,
                                       input stride_t stride);
    logic [STRIDE_W:0] low;
    logic carry_up;
    logic carry_down;
    low = {1'b0, vpn[STRIDE_W-1:0]} + {1'b0, stride};
    carry_up = low[STRIDE_W] && !stride[STRIDE_W-1];
    carry_down = !low[STRIDE_W] && stride[STRIDE_W-1];
    return {
      ({HIGH_W{carry_up}} & up) | ({HIGH_W{carry_down}} & down) |
          ({HIGH_W{!carry_up && !carry_down}} & vpn[VPN_W-1:STRIDE_W]),
      low[STRIDE_W-1:0]
    };
  endfunction

  // Subtract two VPNs in the low bits only, and compare the high bits for a difference of 0 or
  // -1 after the borrow, so that no borrow runs through all 38 bits
  function automatic delta_t vpn_delta(input zt_vpn_t minuend, input delta_high_t minuend_up,
                                       input delta_high_t minuend_down, input zt_vpn_t subtrahend);
    delta_t result;
    logic [STEP_W:0] low;
    logic borrow;
    delta_high_t high;
    low = {1'b0, minuend[STEP_W-1:0]} - {1'b0, subtrahend[STEP_W-1:0]};
    borrow = low[STEP_W];
    high = minuend[VPN_W-1:STEP_W];
    result.low = low[STEP_W-1:0];
    result.high_zero = borrow ? (minuend_down == subtrahend[VPN_W-1:STEP_W]) :
        (high == subtrahend[VPN_W-1:STEP_W]);
    result.high_ones = borrow ? (high == subtrahend[VPN_W-1:STEP_W]) :
        (minuend_up == subtrahend[VPN_W-1:STEP_W]);
    return result;
  endfunction

  logic [STREAMS-1:0] stream_valid_q;
  logic [STREAMS-1:0] stream_valid_d;
  stream_t [STREAMS-1:0] streams_q;
  stream_t [STREAMS-1:0] streams_d;
  stream_t [STREAMS-1:0] trained;
  stream_t fresh;
  logic request_valid_q;
  logic request_valid_d;
  request_t request_q;
  request_t request_d;
  logic [STREAM_W-1:0] issue_turn_q;
  logic [STREAM_W-1:0] alloc_turn_q;

  // Throttle state
  logic [1:0] level_q;
  logic [1:0] level_d;
  logic [15:0] interval_count_q;
  logic [15:0] busy_count_q;
  logic [15:0] busy_count_d;
  logic signed [SCORE_W-1:0] score_high_q;
  logic signed [SCORE_W-1:0] score_low_q;
  logic signed [SCORE_W-1:0] score_high_d;
  logic signed [SCORE_W-1:0] score_low_d;
  logic feedback_q;
  logic feedback_d;
  logic [READS_W-1:0] reads_q;
  logic interval_end;
  logic walker_busy;
  logic useful;
  logic useless;

  // Training, stage 1
  logic report_valid;
  logic [STREAMS-1:0] report_match;
  delta_high_t report_up;
  delta_high_t report_down;
  delta_t report_delta;
  delta_t previous_delta;
  logic report_valid_q;
  zt_pref_train_t report_q;
  high_t report_up_q;
  high_t report_down_q;
  delta_t delta_q;
  delta_t previous_delta_q;
  zt_vpn_t previous_vpn_q;

  // Training, stage 2
  logic stream_near;
  logic stream_fits;
  logic stream_zero;
  logic previous_near;
  logic previous_fits;
  logic previous_zero;
  zt_vpn_t stream_retrain;
  zt_vpn_t previous_retrain;
  logic [STEP_W-1:0] stream_triple;
  logic [STEP_W-1:0] stream_quintuple;
  logic [STEP_W-1:0] previous_triple;
  logic [STEP_W-1:0] previous_quintuple;
  logic [STREAMS-1:0] use_previous;
  logic [STREAMS-1:0] advance;
  logic allocate;
  logic train_valid;
  logic [STREAMS-1:0] train_match;
  logic train_hit;
  logic [STREAMS-1:0] train_free;
  logic [STREAM_W-1:0] train_victim;
  logic [STREAMS-1:0] kill_hit;
  logic [STREAMS-1:0] kill_hit_q;
  logic [STREAMS-1:0] kill_hit_d;
  logic train_killed;
  logic train_seen;

  // Issue
  logic [AHEAD_W-1:0] degree;
  logic issue_load;
  logic [STREAMS-1:0] issue_ready;
  logic [STREAMS-1:0] issue_upper;
  logic [STREAMS-1:0] issue_pick;
  logic [STREAM_W-1:0] issue_index;
  logic issue_valid;
  logic request_killed;
  logic halt;
  zt_ctx_t context_q;
  logic [STREAMS-1:0] context_match;
  logic [STREAMS-1:0] context_match_q;

  // Stepped next VPN of each stream
  zt_vpn_t [STREAMS-1:0] stream_next;
  logic [STREAMS-1:0][STRIDE_W-1:0] stream_stride;
  logic [STREAMS-1:0][STRIDE_W:0] step_low_sum;
  high_t [STREAMS-1:0] step_carry;
  logic [STREAMS-1:0][STRIDE_W-1:0] step_low_q;
  logic [STREAMS-1:0] step_up_q;
  logic [STREAMS-1:0] step_down_q;
  logic [STREAMS-1:0] step_half_q;
  zt_vpn_t [STREAMS-1:0] step_q;
  logic [STREAMS-1:0] step_ready_q;
  logic [STREAMS-1:0] step_ready_d;
  logic [STREAMS-1:0] trained_moved;
  logic [STREAMS-1:0] stream_moved;

  // Three and five times each stream's stride
  logic [STREAMS-1:0][STEP_W-1:0] trained_triple;
  logic [STREAMS-1:0][STEP_W-1:0] trained_quintuple;
  logic [STREAMS-1:0] stride_load;
  logic [STREAMS-1:0][STEP_W-1:0] stride_triple_d;
  logic [STREAMS-1:0][STEP_W-1:0] stride_quintuple_d;
  logic [STREAMS-1:0][STEP_W-1:0] stride_triple_q;
  logic [STREAMS-1:0][STEP_W-1:0] stride_quintuple_q;

  assign halt   = !pref_cfg.enable || pwr_pref_cancel;
  assign degree = level_degree(level_q);

  // Find the stream of the reported event and its distance from the last VPN
  // Every stream's distance is formed before the match selects one, to keep the compare out of
  // the subtractor's path.
  always_comb begin
    report_valid = l2_pref_train.valid && (l2_pref_train.demand_miss || l2_pref_train.pref_hit) &&
        !halt && !(fence_ptw_kill.valid && zt_fence_hits_ctx(
        fence_ptw_kill.fence, l2_pref_train.virt, l2_pref_train.vmid, l2_pref_train.asid));
    report_up = l2_pref_train.vpn[VPN_W-1:STEP_W] + 1'b1;
    report_down = l2_pref_train.vpn[VPN_W-1:STEP_W] - 1'b1;
    report_delta = '0;
    for (int i = 0; i < STREAMS; i++) begin
      report_match[i] = stream_valid_q[i] && (streams_q[i].virt == l2_pref_train.virt) &&
          (streams_q[i].vmid == l2_pref_train.vmid) && (streams_q[i].asid == l2_pref_train.asid);
      if (report_match[i]) begin
        report_delta |= vpn_delta(l2_pref_train.vpn, report_up, report_down, streams_q[i].last);
      end
    end
    previous_delta = vpn_delta(l2_pref_train.vpn, report_up, report_down, report_q.vpn);
  end

  // Register the event for stage 2
  // The event in stage 2 can still move the last VPN of this event's stream, to its own VPN. The
  // distance from that VPN is registered as well, and stage 2 uses it for a stream whose last VPN
  // now equals it, which is right also when the two VPNs were equal before. The choice is not made
  // here from stage 2's outcome, because that chain missed the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= report_valid;
    end
  end

  always_ff @(posedge clk) begin
    report_q <= l2_pref_train;
    report_up_q <= l2_pref_train.vpn[VPN_W-1:STRIDE_W] + 1'b1;
    report_down_q <= l2_pref_train.vpn[VPN_W-1:STRIDE_W] - 1'b1;
    delta_q <= report_delta;
    previous_delta_q <= previous_delta;
    previous_vpn_q <= report_q.vpn;
  end

  // Match the registered event and the fence against the streams
  always_comb begin
    train_killed = fence_ptw_kill.valid &&
        zt_fence_hits_ctx(fence_ptw_kill.fence, report_q.virt, report_q.vmid, report_q.asid);
    train_seen = report_valid_q && !halt;
    train_valid = train_seen && !train_killed;

    // classify both distances
    stream_zero = delta_q.high_zero && (delta_q.low == '0);
    stream_near = (delta_q.high_zero && !delta_q.low[STEP_W-1]) ||
        (delta_q.high_ones && delta_q.low[STEP_W-1]);
    stream_fits = (delta_q.high_zero && !(|delta_q.low[STEP_W-1:STRIDE_W-1])) ||
        (delta_q.high_ones && (&delta_q.low[STEP_W-1:STRIDE_W-1]));
    previous_zero = previous_delta_q.high_zero && (previous_delta_q.low == '0);
    previous_near = (previous_delta_q.high_zero && !previous_delta_q.low[STEP_W-1]) ||
        (previous_delta_q.high_ones && previous_delta_q.low[STEP_W-1]);
    previous_fits = (previous_delta_q.high_zero &&
        !(|previous_delta_q.low[STEP_W-1:STRIDE_W-1])) ||
        (previous_delta_q.high_ones && (&previous_delta_q.low[STEP_W-1:STRIDE_W-1]));
    stream_retrain = !stream_fits ? report_q.vpn :
        vpn_step(report_q.vpn, report_up_q, report_down_q, stride_t'(delta_q.low[STRIDE_W-1:0]));
    previous_retrain = !previous_fits ? report_q.vpn : vpn_step(
        report_q.vpn, report_up_q, report_down_q, stride_t'(previous_delta_q.low[STRIDE_W-1:0]));

    // form the multiples of both distances for a stream that takes one as its stride
    stream_triple = STEP_W'(stride_t'(delta_q.low[STRIDE_W-1:0])) * STEP_W'(3);
    stream_quintuple = STEP_W'(stride_t'(delta_q.low[STRIDE_W-1:0])) * STEP_W'(5);
    previous_triple = STEP_W'(stride_t'(previous_delta_q.low[STRIDE_W-1:0])) * STEP_W'(3);
    previous_quintuple = STEP_W'(stride_t'(previous_delta_q.low[STRIDE_W-1:0])) * STEP_W'(5);

    // pick the distance from the previous event where it wrote the last VPN
    for (int i = 0; i < STREAMS; i++) begin
      use_previous[i] = (streams_q[i].last == previous_vpn_q);
    end

    for (int i = 0; i < STREAMS; i++) begin
      train_match[i] = stream_valid_q[i] && (streams_q[i].virt == report_q.virt) &&
          (streams_q[i].vmid == report_q.vmid) && (streams_q[i].asid == report_q.asid);
      kill_hit[i] = stream_valid_q[i] && fence_ptw_kill.valid && zt_fence_hits_ctx(
          fence_ptw_kill.fence, streams_q[i].virt, streams_q[i].vmid, streams_q[i].asid);
      train_free[i] = !stream_valid_q[i] || kill_hit[i] || kill_hit_q[i];
    end
    train_hit = |train_match;
    train_victim = alloc_turn_q;
    for (int i = STREAMS - 1; i >= 0; i--) begin
      if (train_free[i]) train_victim = STREAM_W'(i);
    end
  end

  // Pick the next stream with prefetches left at the current degree, round-robin
  // No stream is picked in a fence's start cycle, because the fence's match reaches each stream
  // only in the next cycle, and a stream that it covers is left out there.
  always_comb begin
    for (int i = 0; i < STREAMS; i++) begin
      issue_ready[i] = stream_valid_q[i] && (streams_q[i].confidence != '0) &&
          (streams_q[i].ahead < degree) && !kill_hit_q[i] && !(train_seen && train_match[i]) &&
          context_match_q[i] && step_ready_q[i];
      issue_upper[i] = issue_ready[i] && (STREAM_W'(i) >= issue_turn_q);
    end
    issue_pick  = (|issue_upper) ? issue_upper : issue_ready;
    issue_index = '0;
    for (int i = STREAMS - 1; i >= 0; i--) begin
      if (issue_pick[i]) issue_index = STREAM_W'(i);
    end
    issue_valid = (|issue_ready) && !halt && !fence_ptw_kill.valid && PROBE_ENABLE;
  end

  // Step each stream's next VPN into a register over the two cycles after the stream moves
  // The low half and its carry are registered first and the high half is added in the next
  // cycle, because the whole sum in one cycle missed the clock. A stream whose next VPN or stride
  // was written in one of the two previous cycles holds a stale sum and does not issue.
  always_comb begin
    for (int i = 0; i < STREAMS; i++) begin
      stream_next[i] = streams_q[i].next;
      stream_stride[i] = streams_q[i].stride;
      step_low_sum[i] = {1'b0, stream_next[i][STRIDE_W-1:0]} + {1'b0, stream_stride[i]};
      step_carry[i] = {{(HIGH_W - 1) {step_down_q[i]}}, step_up_q[i] || step_down_q[i]};
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STREAMS; i++) begin
      if (!step_half_q[i]) begin
        step_low_q[i]  <= step_low_sum[i][STRIDE_W-1:0];
        step_up_q[i]   <= step_low_sum[i][STRIDE_W] && !stream_stride[i][STRIDE_W-1];
        step_down_q[i] <= !step_low_sum[i][STRIDE_W] && stream_stride[i][STRIDE_W-1];
      end
      if (!step_ready_q[i]) begin
        step_q[i] <= {stream_next[i][VPN_W-1:STRIDE_W] + step_carry[i], step_low_q[i]};
      end
    end
  end

  // Cancel the held request when a fence covers its context
  // Only a valid request is cancelled, because a stale one would also drop the request that is
  // loaded in the same cycle.
  assign request_killed = request_valid_q && fence_ptw_kill.valid && zt_fence_hits_ctx(
      fence_ptw_kill.fence, request_q.virt, request_q.vmid, request_q.asid
  );

  assign pref_l2_req = '{
          valid: request_valid_q && !request_killed && !halt,
          vpn: request_q.vpn,
          virt: request_q.virt,
          ctx: request_q.ctx
      };

  assign issue_load = !request_valid_q || l2_pref_ready;

  // Compare the core's context with the streams a cycle ahead of issue
  // A slot that is opened in this cycle gets no match, because its context changes at the edge.
  always_comb begin
    allocate = train_valid && !train_hit && report_q.demand_miss;
    for (int i = 0; i < STREAMS; i++) begin
      context_match[i] = (zt_ctx_asid(core_pref_ctx, streams_q[i].virt) == streams_q[i].asid) &&
          (zt_ctx_vmid(core_pref_ctx, streams_q[i].virt) == streams_q[i].vmid) &&
          !(allocate && train_victim == STREAM_W'(i));
    end
  end

  // Register each stream's fence match, to drop the stream in the next cycle
  // A slot that a new stream takes in the start cycle is left alone, because the fence covers
  // no stream that opens then.
  always_comb begin
    for (int i = 0; i < STREAMS; i++) begin
      kill_hit_d[i] = kill_hit[i] && !(allocate && train_victim == STREAM_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_match_q <= '0;
      kill_hit_q <= '0;
    end else begin
      context_match_q <= context_match;
      kill_hit_q <= kill_hit_d;
    end
  end

  always_ff @(posedge clk) begin
    context_q <= core_pref_ctx;
  end

  // Train each stream as if the event were its own
  // An event k strides past the last VPN, with k up to one more than the pages ahead, advances the
  // stream. The L2 reports no event for a demand miss that merges into a prefetch MSHR, so the
  // stream must accept the next event beyond such a gap instead of retraining on it.
  // Each candidate next VPN is formed in parallel with the decision, because a chain of adders
  // through it misses the clock. Three and five times the stride come from registers written
  // with the stride, because their adders in front of the compare missed the clock.
  always_comb begin
    for (int i = 0; i < STREAMS; i++) begin
      logic [STEPS_MAX:1][STEP_W-1:0] multiple;
      logic stream_hit;
      logic previous_hit;
      logic zero;
      logic fits;
      stride_t stride;
      zt_vpn_t retrain;
      logic [AHEAD_W-1:0] steps;
      zt_vpn_t step_next;
      trained[i] = streams_q[i];
      trained_moved[i] = 1'b0;
      trained_triple[i] = stride_triple_q[i];
      trained_quintuple[i] = stride_quintuple_q[i];
      zero = use_previous[i] ? previous_zero : stream_zero;
      fits = use_previous[i] ? previous_fits : stream_fits;
      stride = use_previous[i] ? stride_t'(previous_delta_q.low[STRIDE_W-1:0]) :
          stride_t'(delta_q.low[STRIDE_W-1:0]);
      retrain = use_previous[i] ? previous_retrain : stream_retrain;
      step_next = vpn_step(report_q.vpn, report_up_q, report_down_q, streams_q[i].stride);

      // match the distance against one to five strides
      multiple[1] = STEP_W'(streams_q[i].stride);
      multiple[2] = multiple[1] << 1;
      multiple[3] = stride_triple_q[i];
      multiple[4] = multiple[1] << 2;
      multiple[5] = stride_quintuple_q[i];
      steps = '0;
      for (int k = 1; k <= STEPS_MAX; k++) begin
        stream_hit = stream_near && (delta_q.low == multiple[k]);
        previous_hit = previous_near && (previous_delta_q.low == multiple[k]);
        if ((use_previous[i] ? previous_hit : stream_hit) && (k <= 32'(streams_q[i].ahead) + 1) &&
            (steps == '0)) begin
          steps = AHEAD_W'(k);
        end
      end
      advance[i] = (streams_q[i].stride != '0) && (steps != '0) &&
          (report_q.demand_miss || streams_q[i].confidence != '0);
      if (advance[i]) begin
        if (streams_q[i].confidence != CONFIDENCE_MAX) begin
          trained[i].confidence = streams_q[i].confidence + 2'd1;
        end
        trained[i].last = report_q.vpn;
        if (streams_q[i].ahead >= steps) begin
          trained[i].ahead = streams_q[i].ahead - steps;
        end else begin
          trained[i].ahead = '0;
          trained[i].next  = step_next;
          trained_moved[i] = 1'b1;
        end
      end else if (report_q.demand_miss && !zero) begin
        if (streams_q[i].confidence != '0) begin
          trained[i].confidence = streams_q[i].confidence - 2'd1;
          trained[i].next = step_next;
        end else begin
          trained[i].stride = fits ? stride : '0;
          trained[i].next   = retrain;
          if (!fits) begin
            trained_triple[i] = '0;
            trained_quintuple[i] = '0;
          end else if (use_previous[i]) begin
            trained_triple[i] = previous_triple;
            trained_quintuple[i] = previous_quintuple;
          end else begin
            trained_triple[i] = stream_triple;
            trained_quintuple[i] = stream_quintuple;
          end
        end
        trained[i].last  = report_q.vpn;
        trained[i].ahead = '0;
        trained_moved[i] = 1'b1;
      end
    end
    fresh = '{
        virt: report_q.virt,
        vmid: report_q.vmid,
        asid: report_q.asid,
        last: report_q.vpn,
        stride: '0,
        confidence: '0,
        next: report_q.vpn,
        ahead: '0
    };
  end

  // Update the streams and the held request
  always_comb begin
    stream_valid_d = stream_valid_q;
    streams_d = streams_q;
    request_valid_d = request_valid_q && !l2_pref_ready;
    request_d = request_q;
    stream_moved = '0;
    stride_load = '0;
    stride_triple_d = stride_triple_q;
    stride_quintuple_d = stride_quintuple_q;

    // issue one prefetch
    if (issue_load && issue_valid) begin
      request_valid_d = 1'b1;
      request_d = '{
          vpn: streams_q[issue_index].next,
          virt: streams_q[issue_index].virt,
          vmid: streams_q[issue_index].vmid,
          asid: streams_q[issue_index].asid,
          ctx: context_q
      };
      for (int i = 0; i < STREAMS; i++) begin
        if (issue_index == STREAM_W'(i)) begin
          streams_d[i].next = step_q[i];
          streams_d[i].ahead = streams_q[i].ahead + AHEAD_W'(1);
          stream_moved[i] = 1'b1;
        end
      end
    end

    // drop the streams a fence matched a cycle ago and the request it covers now, or everything
    // on drain or disable
    for (int i = 0; i < STREAMS; i++) begin
      if (kill_hit_q[i] || halt) stream_valid_d[i] = 1'b0;
    end
    if (request_killed || halt) request_valid_d = 1'b0;

    // train the matching stream, or open one on a demand miss in a free or dropped slot
    if (train_valid) begin
      if (train_hit) begin
        for (int i = 0; i < STREAMS; i++) begin
          if (train_match[i]) begin
            streams_d[i] = trained[i];
            stream_moved[i] = trained_moved[i];
            stride_load[i] = 1'b1;
            stride_triple_d[i] = trained_triple[i];
            stride_quintuple_d[i] = trained_quintuple[i];
          end
        end
      end else if (report_q.demand_miss) begin
        stream_valid_d[train_victim] = 1'b1;
        streams_d[train_victim] = fresh;
        stream_moved[train_victim] = 1'b1;
        stride_load[train_victim] = 1'b1;
        stride_triple_d[train_victim] = '0;
        stride_quintuple_d[train_victim] = '0;
      end
    end
    step_ready_d = step_half_q & ~stream_moved;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= '0;
      step_half_q <= '0;
      step_ready_q <= '0;
      request_valid_q <= 1'b0;
      issue_turn_q <= '0;
      alloc_turn_q <= '0;
    end else begin
      stream_valid_q  <= stream_valid_d;
      step_half_q     <= ~stream_moved;
      step_ready_q    <= step_ready_d;
      request_valid_q <= request_valid_d;
      if (issue_load && issue_valid) issue_turn_q <= issue_index + STREAM_W'(1);
      if (allocate && !(|train_free)) begin
        alloc_turn_q <= alloc_turn_q + STREAM_W'(1);
      end
    end
  end

  // Stream and request payloads, loaded without reset
  always_ff @(posedge clk) begin
    streams_q <= streams_d;
    request_q <= request_d;
    for (int i = 0; i < STREAMS; i++) begin
      if (stride_load[i]) begin
        stride_triple_q[i] <= stride_triple_d[i];
        stride_quintuple_q[i] <= stride_quintuple_d[i];
      end
    end
  end

  // Count the walker's outstanding reads. An atomic counts as a read from its AW to its R beat,
  // since that beat would otherwise take one off the count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + READS_W'(ptw_mem_arvalid && mem_ptw_arready) +
          READS_W'(ptw_mem_awvalid && mem_ptw_awready) - READS_W'(mem_ptw_rvalid && ptw_mem_rready);
    end
  end

  // Accumulate the interval's accuracy and walker occupancy
  // Each score is useful x (256 - threshold) - useless x threshold, which is at least 0 exactly
  // when useful / (useful + useless) reaches threshold / 256, so no divide is needed.
  always_comb begin
    useful = l2_pref_train.valid && l2_pref_train.useful;
    useless = l2_pref_train.valid && l2_pref_train.useless;
    interval_end = (pref_cfg.interval == '0) || (interval_count_q >= pref_cfg.interval - 16'd1);
    busy_count_d = busy_count_q + 16'(32'(reads_q) >= 32'(pref_cfg.reads_high));
    walker_busy = busy_count_d > {1'b0, pref_cfg.interval[15:1]};
    score_high_d = score_high_q;
    score_low_d = score_low_q;
    if (useful) begin
      score_high_d += SCORE_W'(9'd256 - 9'(pref_cfg.accuracy_high));
      score_low_d += SCORE_W'(9'd256 - 9'(pref_cfg.accuracy_low));
    end
    if (useless) begin
      score_high_d -= SCORE_W'(pref_cfg.accuracy_high);
      score_low_d -= SCORE_W'(pref_cfg.accuracy_low);
    end
    feedback_d = feedback_q || useful || useless;
  end

  // Choose the level at the end of each interval
  always_comb begin
    level_d = level_q;
    if (walker_busy || (feedback_d && score_low_d < 0)) begin
      if (level_q != 2'd0) level_d = level_q - 2'd1;
    end else if (!feedback_d || score_high_d >= 0) begin
      if (level_q != 2'd3) level_d = level_q + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      interval_count_q <= '0;
      busy_count_q <= '0;
      score_high_q <= '0;
      score_low_q <= '0;
      feedback_q <= 1'b0;
    end else if (!pref_cfg.enable) begin
      level_q <= '0;
      interval_count_q <= '0;
      busy_count_q <= '0;
      score_high_q <= '0;
      score_low_q <= '0;
      feedback_q <= 1'b0;
    end else if (interval_end) begin
      level_q <= level_d;
      interval_count_q <= '0;
      busy_count_q <= '0;
      score_high_q <= '0;
      score_low_q <= '0;
      feedback_q <= 1'b0;
    end else begin
      interval_count_q <= interval_count_q + 16'd1;
      busy_count_q <= busy_count_d;
      score_high_q <= score_high_d;
      score_low_q <= score_low_d;
      feedback_q <= feedback_d;
    end
  end

  assign pref_throttle = level_q;

endmodule
