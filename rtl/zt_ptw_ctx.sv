// Walker context table

module zt_ptw_ctx
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic clk,
    input logic rst_n,

    // new walk, accepted into the lowest free context. The fence probe reads the identity and
    // page of the request, and the kill count its resent bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  zt_walk_req_t     l2_ptw_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             req_accept,
    input  logic             req_prefetch,
    input  logic             req_killed,
    input  walk_ctx_t        alloc_walk,
    output logic [CTX_W-1:0] alloc_index,
    input  zt_walk_promote_t l2_ptw_promote,

    // kills by fence and by the L2's release of a prefetch
    input  logic [L2_MSHRS-1:0]        l2_ptw_kill,
    input  zt_fence_req_t              fence_ptw_kill,
    input  zt_fence_req_t              fence_ptw_probe,
    output logic                       ptw_fence_hold,
    output logic [WALK_CTX-1:0]        kill_hit,
    output logic [WALK_CTX-1:0]        fence_kill_hit,
    output logic [WALK_CTX-1:0]        protect,
    output logic [WALK_CTX-1:0][  1:0] kills_q,

    // step pipeline
    input logic             step_grant_valid,
    input logic [CTX_W-1:0] step_grant_index,
    input logic             step_valid,
    input logic [CTX_W-1:0] step_index,
    input walk_ctx_t        step_walk_d,

    // decoded R beat and leaf replay
    input logic             beat_valid,
    input logic [CTX_W-1:0] beat_index,
    input walk_ctx_t        beat_walk_d,
    input logic             replay_load,
    input logic [CTX_W-1:0] replay_index,

    // PMP answers and the AR grant
    input logic             answer_valid,
    input logic [CTX_W-1:0] answer_index,
    input logic             answer_allow,
    input logic             write_check_valid,
    input logic [CTX_W-1:0] write_check_index,
    input logic             write_answer_valid,
    input logic [CTX_W-1:0] write_answer_index,
    input logic             ar_load,
    input logic [CTX_W-1:0] ar_index,

    // atomics
    input logic                aw_load,
    input logic [   CTX_W-1:0] aw_index,
    input logic [WALK_CTX-1:0] atomic_done,
    input logic [WALK_CTX-1:0] atomic_matched,
    input logic [WALK_CTX-1:0] atomic_error,

    // response grant
    input logic             rsp_grant_valid,
    input logic [CTX_W-1:0] rsp_index,

    // contexts and their classes
    output walk_ctx_t [WALK_CTX-1:0]           ctx_q,
    output logic      [WALK_CTX-1:0]           ctx_idle,
    output logic      [WALK_CTX-1:0]           ctx_demand,
    output logic      [WALK_CTX-1:0]           ctx_prefetch,
    output logic      [WALK_CTX-1:0]           ctx_waiting,
    output logic      [WALK_CTX-1:0]           ctx_cancel,
    output logic      [WALK_CTX-1:0]           ctx_killed,
    output logic      [WALK_CTX-1:0]           ctx_restart,
    output logic      [WALK_CTX-1:0]           ctx_drop,
    output logic      [WALK_CTX-1:0][PA_W-1:0] ctx_addr,

    // ready flags and idle status, registered
    output logic ready_q,
    output logic pref_ready_q,
    output logic idle_q
);

  localparam int unsigned PREF_FREE_MIN = 3;
  localparam int unsigned COUNT_W = $clog2(WALK_CTX + 1);
  localparam logic [1:0] KILLS_PROTECT = 2'd2;

  walk_ctx_t [WALK_CTX-1:0] ctx_d;
  walk_ctx_t [WALK_CTX-1:0] early_d;
  walk_ctx_t [WALK_CTX-1:0] answer_pass;
  walk_ctx_t [WALK_CTX-1:0] answer_deny;
  walk_ctx_t step_next;
  walk_ctx_t beat_next;
  logic [WALK_CTX-1:0] alloc_take;
  logic [WALK_CTX-1:0] step_take;
  logic [WALK_CTX-1:0] beat_take;
  logic [WALK_CTX-1:0] answer_take;
  logic [WALK_CTX-1:0] answer_allow_walk;
  logic [WALK_CTX-1:0] ctx_leaving;
  logic [WALK_CTX-1:0] ctx_en;
  logic [WALK_CTX-1:0] promote_hit;
  logic kill_all;

  // fence compares, registered one cycle ahead of the kill
  logic probe_valid_q;
  logic probe_filter_q;
  logic [WALK_CTX-1:0] probe_ctx_d;
  logic [WALK_CTX-1:0] probe_ctx_q;
  zt_vpn_equal_t [WALK_CTX-1:0] probe_levels_d;
  zt_vpn_equal_t [WALK_CTX-1:0] probe_levels_q;
  logic [WALK_CTX-1:0] fence_hit;

  logic [WALK_CTX-1:0] free_next;
  logic [COUNT_W-1:0] free_count_d;
  logic idle_d;

  // Classify contexts
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      ctx_idle[i] = (ctx_q[i].state == CTX_IDLE);
      ctx_demand[i] = !ctx_q[i].prefetch;
      ctx_prefetch[i] = ctx_q[i].prefetch;
      ctx_cancel[i] = ctx_q[i].restart || ctx_q[i].drop;
      ctx_killed[i] = ctx_q[i].killed;
      ctx_restart[i] = ctx_q[i].restart;
      ctx_drop[i] = ctx_q[i].drop;
      ctx_waiting[i] = (ctx_q[i].state == CTX_ARQ);
      ctx_addr[i] = ctx_q[i].addr;
      promote_hit[i] = l2_ptw_promote.valid && !ctx_idle[i] &&
          (ctx_q[i].mshr == l2_ptw_promote.mshr);
    end
  end

  // Find the lowest free context
  always_comb begin
    alloc_index = '0;
    for (int i = WALK_CTX - 1; i >= 0; i--) begin
      if (ctx_idle[i]) alloc_index = CTX_W'(i);
    end
  end

  // Compare the fence about to start with every walk, and with a walk accepted now, one cycle
  // ahead, so that the kill only adds the level each walk has reached
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      if (req_accept && (alloc_index == CTX_W'(i))) begin
        probe_ctx_d[i] = zt_fence_hits_ctx(
            fence_ptw_probe.fence,
            l2_ptw_req.virt,
            zt_ctx_vmid(
                l2_ptw_req.ctx, l2_ptw_req.virt
            ),
            zt_ctx_asid(
                l2_ptw_req.ctx, l2_ptw_req.virt)
        );
        probe_levels_d[i] = zt_vpn_levels_equal(l2_ptw_req.vpn, zt_va_vpn(fence_ptw_probe.fence.addr));
      end else begin
        probe_ctx_d[i] = zt_fence_hits_ctx(
            fence_ptw_probe.fence,
            ctx_q[i].virt,
            zt_ctx_vmid(
                ctx_q[i].ctx, ctx_q[i].virt
            ),
            zt_ctx_asid(
                ctx_q[i].ctx, ctx_q[i].virt)
        );
        probe_levels_d[i] = zt_vpn_levels_equal(ctx_q[i].vpn, zt_va_vpn(fence_ptw_probe.fence.addr));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probe_valid_q <= 1'b0;
    else probe_valid_q <= fence_ptw_probe.valid;
  end

  always_ff @(posedge clk) begin
    if (fence_ptw_probe.valid) begin
      probe_filter_q <= zt_fence_va_filter(fence_ptw_probe.fence);
      probe_ctx_q <= probe_ctx_d;
      probe_levels_q <= probe_levels_d;
    end
  end

  // Find the walks the fence covers, and the protected ones among them
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      fence_hit[i] = probe_ctx_q[i] &&
          (!probe_filter_q || zt_levels_same_page(probe_levels_q[i], walk_reach(ctx_q[i])));
      protect[i] = !ctx_idle[i] && !ctx_q[i].prefetch && (kills_q[i] == KILLS_PROTECT);
    end
  end

  assign ptw_fence_hold = probe_valid_q && (|(fence_hit & protect));

  // Kill the covered walks. The flush of a wake comes without a probe and kills every walk.
  // A protected walk that restarted from its root since the fence unit last saw the hold can
  // match here. It is left running, because it reads its tables after the start and fills
  // nothing.
  assign kill_all = (fence_ptw_kill.fence.kind == FENCE_FLUSH_ALL);

  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      kill_hit[i] = fence_ptw_kill.valid && !ctx_idle[i] && (kill_all || fence_hit[i]) &&
          !(probe_valid_q && protect[i]);
      fence_kill_hit[i] = kill_hit[i];

      // Kill a prefetch that the L2 released, once
      kill_hit[i] |= l2_ptw_kill[ctx_q[i].mshr] && !ctx_idle[i] && ctx_q[i].prefetch &&
          !ctx_q[i].drop;
    end
  end

  // Count the kills of each demand walk up to protection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kills_q <= '0;
    end else begin
      for (int i = 0; i < WALK_CTX; i++) begin
        if (req_accept && (alloc_index == CTX_W'(i))) begin
          kills_q[i] <= 2'(req_killed && !req_prefetch) + 2'(l2_ptw_req.resent && !req_prefetch);
        end else if (kill_hit[i] && !ctx_q[i].prefetch && (kills_q[i] != KILLS_PROTECT)) begin
          kills_q[i] <= kills_q[i] + 2'd1;
        end
      end
    end
  end

  // Finish the shared step and beat results, and walk a fault again without the walk caches
  // when a cache hit led to it
  always_comb begin
    step_next = step_walk_d;
    if (retry_wanted(step_walk_d)) step_next = retry_uncached(step_walk_d);
    beat_next = beat_walk_d;
    if (retry_wanted(beat_walk_d)) beat_next = retry_uncached(beat_walk_d);
  end

  // Advance every context. The step result, the beat, the PMP answer and the AR grant are
  // selected after the transitions that wait on none of them, each over only the fields it
  // changes, because all four arrive late in the cycle.
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      alloc_take[i] = req_accept && (alloc_index == CTX_W'(i));
      step_take[i] = (ctx_q[i].state == CTX_LOOK) && step_valid && (step_index == CTX_W'(i)) &&
          !ctx_cancel[i];
      beat_take[i] = (ctx_q[i].state == CTX_READ) && beat_valid && (beat_index == CTX_W'(i));
      answer_take[i] = !ctx_cancel[i] &&
          (((ctx_q[i].state == CTX_PMP) && answer_valid && (answer_index == CTX_W'(i))) ||
           ((ctx_q[i].state == CTX_WRITE_CHECK) && write_answer_valid &&
            (write_answer_index == CTX_W'(i))));
      ctx_leaving[i] = rsp_grant_valid && (rsp_index == CTX_W'(i));

      // Take the transitions that wait on no late result
      early_d[i] = ctx_q[i];
      unique case (ctx_q[i].state)
        CTX_IDLE: begin
          if (alloc_take[i]) early_d[i] = alloc_walk;
        end
        CTX_STEP: begin
          if (ctx_q[i].restart) begin
            early_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end else if (step_grant_valid && (step_grant_index == CTX_W'(i))) begin
            early_d[i].state = CTX_LOOK;
          end
        end
        CTX_LOOK, CTX_PMP, CTX_WRITE_CHECK: begin
          // A walk killed while its step or check is out waits for the result
          if ((step_valid && (step_index == CTX_W'(i)) && (ctx_q[i].state == CTX_LOOK)) ||
              (answer_valid && (answer_index == CTX_W'(i)) && (ctx_q[i].state == CTX_PMP)) ||
              (write_answer_valid && (write_answer_index == CTX_W'(i)) &&
               (ctx_q[i].state == CTX_WRITE_CHECK))) begin
            if (ctx_q[i].restart) begin
              early_d[i] = restart_walk(ctx_q[i]);
            end else if (ctx_q[i].drop) begin
              early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
            end
          end
        end
        CTX_ARQ: begin
          if (ctx_q[i].restart) begin
            early_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end
        end
        CTX_READ: ;
        CTX_DONE: begin
          if (rsp_grant_valid && (rsp_index == CTX_W'(i))) early_d[i].state = CTX_IDLE;
        end
        CTX_DECIDE, CTX_RESUME, CTX_WRITE_PMP, CTX_AWQ: begin
          if (ctx_q[i].restart) begin
            early_d[i] = restart_walk(ctx_q[i]);
          end else if (ctx_q[i].drop) begin
            early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
          end else if (ctx_q[i].state == CTX_DECIDE) begin
            early_d[i] = decide_update(ctx_q[i]);
          end else if ((ctx_q[i].state == CTX_RESUME) && replay_load &&
                       (replay_index == CTX_W'(i))) begin
            early_d[i].state = CTX_READ;
          end else if ((ctx_q[i].state == CTX_WRITE_PMP) && write_check_valid &&
                       (write_check_index == CTX_W'(i))) begin
            early_d[i].state = CTX_WRITE_CHECK;
          end else if ((ctx_q[i].state == CTX_AWQ) && aw_load && (aw_index == CTX_W'(i))) begin
            early_d[i].state = CTX_ATOMIC;
          end
        end
        CTX_ATOMIC: begin
          if (atomic_done[i]) begin
            if (ctx_q[i].restart) early_d[i] = restart_walk(ctx_q[i]);
            else if (ctx_q[i].drop) early_d[i] = finish_fault(ctx_q[i], EXC_ACCESS, RSN_NONE);
            else early_d[i] = finish_atomic(ctx_q[i], atomic_matched[i], atomic_error[i]);
          end
        end
        default: early_d[i].state = CTX_IDLE;
      endcase
      if ((ctx_q[i].state != CTX_DONE) && retry_wanted(early_d[i])) begin
        early_d[i] = retry_uncached(early_d[i]);
      end

      // Prepare both outcomes of a PMP answer. A read check that allows, or whose walk is
      // killed in the cycle of the answer, waits in ARQ, whose mark then restarts or drops
      // the walk.
      answer_pass[i] = ctx_q[i];
      if (ctx_q[i].state == CTX_PMP) begin
        answer_pass[i].state = CTX_ARQ;
        answer_deny[i] = fault_walk(ctx_q[i], EXC_ACCESS, RSN_PMP);
      end else begin
        answer_pass[i].state = CTX_AWQ;
        answer_deny[i] = fail_update(ctx_q[i], ctx_q[i].update_need,
                                     make_fault(EXC_ACCESS, RSN_PMP, '0, 1'b0));
      end
      if (retry_wanted(answer_deny[i])) answer_deny[i] = retry_uncached(answer_deny[i]);
      answer_allow_walk[i] = answer_allow || ((ctx_q[i].state == CTX_PMP) && kill_hit[i]);

      // Let the beat, the step result and the PMP answer select last
      ctx_d[i] = early_d[i];
      if (beat_take[i]) ctx_d[i] = beat_next;
      if (step_take[i]) ctx_d[i] = step_next;
      if (answer_take[i]) ctx_d[i] = answer_allow_walk[i] ? answer_pass[i] : answer_deny[i];
      if (ar_load && (ar_index == CTX_W'(i))) ctx_d[i].state = CTX_READ;

      // Write the kill marks, the prefetch bit and the access set from their own selects.
      // The state that sees a mark restarts or drops the walk.
      ctx_d[i].killed = alloc_take[i] ? alloc_walk.killed : ctx_q[i].killed;
      ctx_d[i].drop = alloc_take[i] ? alloc_walk.drop : ctx_q[i].drop;
      if (kill_hit[i] && !ctx_leaving[i]) begin
        ctx_d[i].killed = 1'b1;
        if (ctx_q[i].prefetch) ctx_d[i].drop = 1'b1;
        else ctx_d[i].restart = 1'b1;
      end

      ctx_d[i].prefetch = alloc_take[i] ? alloc_walk.prefetch : ctx_q[i].prefetch;
      ctx_d[i].access = alloc_take[i] ? alloc_walk.access : ctx_q[i].access;
      if (promote_hit[i] && l2_ptw_promote.promote) ctx_d[i].prefetch = 1'b0;
      if (promote_hit[i]) ctx_d[i].access = ctx_d[i].access | l2_ptw_promote.access;

      ctx_en[i] = !ctx_idle[i] || alloc_take[i];
    end
  end

  for (genvar i = 0; i < WALK_CTX; i++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ctx_q[i] <= '0;
      else if (ctx_en[i]) ctx_q[i] <= ctx_d[i];
    end
  end

  // Count free contexts for the ready flags. Only a response frees a context and only a new
  // walk takes one, so the count leaves out the PMP answer and the R beat for timing.
  always_comb begin
    free_count_d = '0;
    for (int i = 0; i < WALK_CTX; i++) begin
      free_next[i] = (ctx_idle[i] && !(req_accept && (alloc_index == CTX_W'(i)))) ||
          (rsp_grant_valid && (rsp_index == CTX_W'(i)));
      free_count_d = free_count_d + COUNT_W'(free_next[i]);
    end
    idle_d = (free_count_d == COUNT_W'(WALK_CTX)) && !rsp_grant_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      pref_ready_q <= 1'b0;
      idle_q <= 1'b0;
    end else begin
      ready_q <= (free_count_d != '0);
      pref_ready_q <= (free_count_d >= COUNT_W'(PREF_FREE_MIN));
      idle_q <= idle_d;
    end
  end

endmodule
