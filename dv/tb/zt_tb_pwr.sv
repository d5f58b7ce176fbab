// Power controller model

package zt_tb_pwr;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;

  // Cycles from req at the power port to the earliest answer: two synchronizer flops and the
  // answer flop
  localparam int unsigned PWR_MIN_ANSWER = 3;

  // Encoding of the power port's state field that names no state
  localparam int unsigned PWR_STATE_UNUSED = 3;

  function automatic string state_text(zt_pwr_state_e state);
    return (int'(state) == PWR_STATE_UNUSED) ? "state 3" : state.name();
  endfunction

  // Register offsets and CORE_STATUS fields
  localparam logic [APB_ADDR_W-1:0] CORE_STATUS_BASE = 16'h0100;

  typedef struct packed {
    zt_core_state_e state;
    logic idle;
    logic [5:0] count;
    logic marker;
    logic [7:0] overflows;
  } zt_core_status_t;

  function automatic zt_core_status_t decode_core_status(logic [APB_DATA_W-1:0] data);
    zt_core_status_t status;
    status.state = zt_core_state_e'(data[2:0]);
    status.idle = data[4];
    status.count = data[13:8];
    status.marker = data[16];
    status.overflows = data[31:24];
    return status;
  endfunction

  // What the controller believes of its core
  typedef enum {
    PV_AWAKE,
    PV_ASLEEP_RET,
    PV_ASLEEP_OFF,
    PV_WAKING,
    PV_RESET
  } zt_pwr_view_e;

  typedef enum {
    ACT_SLEEP,
    ACT_WAKE,
    ACT_REQUEST,
    ACT_RESET
  } zt_pwr_act_e;

  // One step of the controller; wanted is 0 for deny, 1 for accept, -1 for either
  typedef struct {
    zt_pwr_act_e act;
    zt_pwr_state_e state;
    int unsigned hold;
    bit slice;
    bit ret;
    int wanted;
  } zt_pwr_action_t;

  // Controller of one core: four-phase request, resets held through sleep, unannounced resets
  class zt_pwr_ctl extends zt_pwr_driver;
    zt_env env;

    // knobs
    bit hold_resets = 1'b1;
    bit ret_high_in_off = 1'b0;
    int unsigned reset_delay_max = 4;
    int unsigned run_gap_min = 1;
    int unsigned run_gap_max = 12;
    bit auto_wake = 1'b1;
    int unsigned sleep_min = 20;
    int unsigned sleep_max = 400;
    bit quiet = 1'b0;

    // From the cycle a deny is seen, drive deny_state with req still high for deny_hold more
    // cycles; -1 drops req at once
    int deny_state = -1;
    int unsigned deny_hold = 0;
    int unsigned hold_left;

    // The same for an accept, from the cycle it reaches the port
    int accept_state = -1;
    int unsigned accept_hold = 0;
    int unsigned accept_left;

    zt_pwr_action_t actions[$];
    zt_pwr_action_t current;
    zt_pwr_view_e view;
    zt_pwr_state_e slept;
    bit holding_core;
    bit holding_ret;
    longint unsigned reset_at;
    longint unsigned wake_at;
    longint unsigned run_gap_end;
    bit gap_running;
    longint unsigned reset_until;
    bit resetting;

    // unannounced reset seen at the port
    bit foreign_reset;
    bit foreign_ret_all;
    bit request_hit_by_reset;
    bit run_kept;

    // the wake after a cluster reset or an unannounced slice reset, until the ports open
    bit reset_waking;
    longint unsigned reset_open_at;
    bit raised_waking;

    // results a test may read
    bit last_accept;
    bit last_deny;
    longint unsigned answers;
    longint unsigned sleeps_ret;
    longint unsigned sleeps_off;
    longint unsigned wakes;
    longint unsigned resets;
    longint unsigned run_at;
    longint unsigned run_accept_at;
    longint unsigned wake_latency;
    longint unsigned first_ready_at;
    longint unsigned first_take_at;
    bit wake_measured;
    bit ready_seen;
    longint unsigned view_changes;
    bit closed_error_reported;

    function new(zt_vif_t vif, zt_tb_cfg cfg, int unsigned core, zt_env env);
      super.new(vif, cfg, core);
      this.env = env;
      view = PV_AWAKE;
    endfunction

    function void note(string text);
      if (!quiet) zt_info($sformatf("pwr core %0d: %s", core, text));
    endfunction

    function void set_view(zt_pwr_view_e next);
      if (next != view) view_changes++;
      view = next;
    endfunction

    function bit asleep();
      return view == PV_ASLEEP_RET || view == PV_ASLEEP_OFF;
    endfunction

    // Queue steps
    function void queue_action(zt_pwr_act_e act, zt_pwr_state_e state, int unsigned hold,
                               bit slice, bit ret, int wanted);
      zt_pwr_action_t action;
      action.act = act;
      action.state = state;
      action.hold = hold;
      action.slice = slice;
      action.ret = ret;
      action.wanted = wanted;
      actions.push_back(action);
    endfunction

    function void sleep(zt_pwr_state_e state, int wanted = -1);
      queue_action(ACT_SLEEP, state, 0, 1'b0, 1'b0, wanted);
    endfunction

    function void wake();
      queue_action(ACT_WAKE, PWR_RUN, 0, 1'b0, 1'b0, 1);
    endfunction

    function void request(zt_pwr_state_e state, int wanted);
      queue_action(ACT_REQUEST, state, 0, 1'b0, 1'b0, wanted);
    endfunction

    // Reset without a handshake; slice 0 with ret 1 asserts core_ret_rst_n alone
    function void reset(int unsigned hold, bit ret, bit slice = 1'b1);
      queue_action(ACT_RESET, PWR_RUN, hold, slice, ret, -1);
    endfunction

    // An OFF wake, or the end of a reset that also cleared retention, leaves the core nothing
    // from before, so every later answer must match the page tables of now
    function void forget_stale();
      foreach (env.sb.stale[core][i])
        if (env.sb.stale[core][i].removed_at < 0)
          env.sb.stale[core][i].removed_at = longint'(zt_cycle);
    endfunction

    function bit lookup_ready();
      for (int p = 0; p < DTLB_PORTS; p++) if (vif.dtlb_lsu_ready[core][p]) return 1'b1;
      return vif.itlb_ifu_ready[core];
    endfunction

    function bit any_port_ready();
      return lookup_ready() || vif.fence_core_ready[core];
    endfunction

    function bit lookup_taken();
      for (int p = 0; p < DTLB_PORTS; p++)
        if (vif.dtlb_lsu_ready[core][p] && vif.lsu_dtlb_req[core][p].valid) return 1'b1;
      return vif.itlb_ifu_ready[core] && vif.ifu_itlb_req[core].valid;
    endfunction

    function bit misses_open();
      for (int l1 = 0; l1 < 2; l1++)
        for (int t = 0; t < DTLB_MQ_DEPTH; t++) if (env.sb.tag_open[core][l1][t]) return 1'b1;
      return 1'b0;
    endfunction

    // Drain checks at the cycle a sleep is accepted
    function void check_drained();
      if (env.fence[core].busy)
        zt_error($sformatf("core %0d sleep accepted with %s in flight since cycle %0d", core,
                           fence_text(env.fence[core].active), env.fence[core].started));
      if (misses_open())
        zt_error($sformatf("core %0d sleep accepted with %0d miss tags still open", core,
                           env.sb.open_tags()));
    endfunction

    function void answer(bit accept);
      check_answer(accept);
      last_accept = accept;
      last_deny = !accept;
      if (!accept && deny_state >= 0) hold_left = deny_hold;
      answers++;
      if (accept) accepted++;
      else denied++;
      phase = 2;
    endfunction

    // Rules on one answer, by the state the request met
    function void check_answer(bit accept);
      string what;
      what = $sformatf("core %0d %s request (%s)", core, state_text(state), view.name());
      if (zt_cycle - since - 1 < PWR_MIN_ANSWER)
        zt_error($sformatf("%s answered %0d cycles after req reached the port, expected %0d or more",
                           what, zt_cycle - since - 1, PWR_MIN_ANSWER));
      if (current.wanted == 1 && !accept && !(request_hit_by_reset && !run_kept))
        zt_error($sformatf("%s denied, expected accept", what));
      if (current.wanted == 0 && accept && !request_hit_by_reset && !raised_waking)
        zt_error($sformatf("%s accepted, expected deny", what));

      // the unused encoding is denied in every state and changes nothing
      if (int'(state) == PWR_STATE_UNUSED) begin
        if (accept) zt_error($sformatf("%s accepted, the unused state must be denied", what));
        else note("state 3 denied");
        return;
      end

      if (state == PWR_RUN) begin
        // A RUN that reaches the agent while the core still wakes from a reset is
        // accepted in the first AWAKE cycle, and one that comes later is denied. The ports open
        // in the first AWAKE cycle, and the agent takes req three cycles after it is driven, so
        // either answer is allowed when the ports opened within a cycle of that.
        if (raised_waking) begin
          if (accept && !reset_waking && reset_open_at < since + 3)
            zt_error($sformatf("%s accepted, but the ports opened after the reset %0d cycles before it was taken",
                               what, since + 3 - reset_open_at));
          if (!accept && (reset_waking || reset_open_at > since + 4))
            zt_error($sformatf("%s denied while the core still woke from a reset without a handshake",
                               what));
          runs_waking++;
          if (accept) begin
            run_accept_at = zt_cycle;
            wakes++;
            note($sformatf("RUN raised during the wake after a reset accepted %0d cycles after RUN reached the port",
                           zt_cycle - since - 1));
          end else begin
            note("RUN raised as the wake after a reset ended denied");
          end
          return;
        end
        if (run_kept && !accept)
          zt_error($sformatf("%s raised before a reset without a handshake was denied", what));
        if (view == PV_AWAKE && accept && !request_hit_by_reset)
          zt_error($sformatf("%s accepted while AWAKE", what));

        // A RUN raised before a reset without a handshake is kept through it and accepted
        // when the core becomes AWAKE, which the model sees after the reset has ended
        if (view == PV_AWAKE && accept && request_hit_by_reset) begin
          run_accept_at = zt_cycle;
          wakes++;
          note($sformatf("RUN held through a reset accepted %0d cycles after RUN reached the port",
                         zt_cycle - since));
        end
        if (view == PV_WAKING) begin
          if (!accept && !request_hit_by_reset)
            zt_error($sformatf("%s denied after the resets were released", what));
          if (accept) begin
            run_accept_at = zt_cycle;
            wakes++;
            note($sformatf("RUN accepted %0d cycles after RUN reached the port", zt_cycle - run_at));
            set_view(PV_AWAKE);
          end
        end
        return;
      end

      // sleep requests
      if (!accept) begin
        note($sformatf("%s denied", state.name()));
        return;
      end
      if (view != PV_AWAKE && view != PV_RESET) begin
        note($sformatf("%s accepted in %s", state.name(), view.name()));
        return;
      end
      if (view == PV_AWAKE) check_drained();

      // an accept that raced an unannounced reset makes that reset the sleep's own
      foreign_reset = 1'b0;
      slept = state;
      if (state == PWR_RET) sleeps_ret++;
      else sleeps_off++;
      set_view((state == PWR_RET) ? PV_ASLEEP_RET : PV_ASLEEP_OFF);
      closed_error_reported = 1'b0;
      reset_at = zt_cycle + ((reset_delay_max != 0) ? $urandom_range(reset_delay_max) : 0);
      wake_at = zt_cycle + $urandom_range(sleep_min, sleep_max);
      note($sformatf("%s accepted", state.name()));
    endfunction

    virtual function void sample();
      zt_pwr_rsp_t rsp;
      bit in_reset;
      rsp = vif.pwr_pctl_rsp[core];

      // a cluster reset wakes every core
      if (!vif.rst_n) begin
        phase = 0;
        hold_left = 0;
        accept_left = 0;
        set_view(PV_AWAKE);
        holding_core = 1'b0;
        holding_ret = 1'b0;
        gap_running = 1'b0;
        resetting = 1'b0;
        foreign_reset = 1'b0;
        // every core wakes as from OFF after a cluster reset, without a request
        reset_waking = 1'b1;
        return;
      end
      if (rsp.accept && rsp.deny) zt_error($sformatf("core %0d power accept and deny together", core));

      // resets not made by the sleep sequence
      in_reset = !vif.core_rst_n[core];
      if (in_reset && !foreign_reset && !asleep() && !(view == PV_WAKING && gap_running)) begin
        foreign_reset = 1'b1;
        foreign_ret_all = !vif.core_ret_rst_n[core];
        resets++;
        if (phase == 1) begin
          request_hit_by_reset = 1'b1;
          run_kept = (state == PWR_RUN) && (view == PV_WAKING);
        end
        note($sformatf("reset without a handshake%s in %s", foreign_ret_all ? " (with retention)" : "",
                       view.name()));
        set_view(PV_RESET);
      end
      if (foreign_reset) begin
        if (vif.core_ret_rst_n[core]) foreign_ret_all = 1'b0;
        if (!in_reset) begin
          foreign_reset = 1'b0;
          if (foreign_ret_all) forget_stale();
          set_view(PV_AWAKE);
          reset_waking = 1'b1;
          wake_measured = 1'b0;
          run_at = zt_cycle;
          ready_seen = 1'b0;
        end
      end

      // handshake
      unique case (phase)
        1: begin
          if (rsp.accept || rsp.deny) answer(rsp.accept);
          else if (zt_cycle - since > cfg.watchdog) begin
            zt_error($sformatf("core %0d power request %s got no answer in %0d cycles", core,
                               state.name(), cfg.watchdog));
            phase = 2;
          end
        end
        2: begin
          if (!rsp.accept && !rsp.deny) phase = 0;
          else if (rsp.accept != last_accept)
            zt_error($sformatf("core %0d power answer changed before it dropped", core));
        end
        default: if (rsp.accept || rsp.deny)
            zt_error($sformatf("core %0d power answer with no request", core));
      endcase

      if (reset_waking && view == PV_AWAKE && any_port_ready()) begin
        reset_waking = 1'b0;
        reset_open_at = zt_cycle;
      end

      // first ready cycle and first lookup after a wake
      if (view == PV_AWAKE && !wake_measured && run_at != 0) begin
        if (!ready_seen && lookup_ready()) begin
          ready_seen = 1'b1;
          first_ready_at = zt_cycle;
        end
        if (lookup_taken()) begin
          wake_measured = 1'b1;
          first_take_at = zt_cycle;
          wake_latency = zt_cycle - run_at;
          note($sformatf("first lookup taken %0d cycles after the wake began", wake_latency));
        end
      end

      // the ports stay closed from the accept of a sleep until RUN is accepted, and may open in
      // the cycle the accept is seen
      if ((asleep() || view == PV_WAKING) && any_port_ready() && !closed_error_reported) begin
        zt_error($sformatf("core %0d port ready while %s", core, view.name()));
        closed_error_reported = 1'b1;
      end
    endfunction

    // Start the next step when the handshake is idle
    function void start_action();
      zt_pwr_state_e legacy;
      if (actions.size() == 0 && queue.size() != 0) begin
        // requests queued by tests that know only the base driver
        legacy = queue.pop_front();
        if (legacy == PWR_RUN) begin
          if (asleep()) wake();
          else if (view == PV_AWAKE) request(PWR_RUN, 0);
        end else if (view == PV_AWAKE) begin
          sleep(legacy);
        end
      end
      if (actions.size() == 0 && auto_wake && asleep() && zt_cycle >= wake_at) wake();
      if (actions.size() == 0) return;

      current = actions.pop_front();
      request_hit_by_reset = 1'b0;
      run_kept = 1'b0;
      raised_waking = reset_waking && current.act == ACT_REQUEST && current.state == PWR_RUN;
      unique case (current.act)
        ACT_SLEEP, ACT_REQUEST: begin
          state = current.state;
          phase = 1;
          since = zt_cycle;
        end
        ACT_WAKE: begin
          if (!asleep()) begin
            note("wake asked while not asleep, skipped");
            return;
          end
          holding_core = 1'b0;
          holding_ret = 1'b0;
          if (slept == PWR_OFF) forget_stale();
          set_view(PV_WAKING);
          gap_running = 1'b1;
          run_gap_end = zt_cycle + $urandom_range(run_gap_min, run_gap_max);
        end
        default: begin
          resetting = 1'b1;
          reset_until = zt_cycle + current.hold;
          holding_core = current.slice;
          holding_ret = current.ret;
        end
      endcase
    endfunction

    virtual function void drive();
      zt_pwr_req_t req;
      if (vif.rst_n) begin
        if (phase == 0 && !gap_running && !resetting && view != PV_RESET) start_action();

        // resets of a sleep follow the accept after a short delay
        if (asleep() && hold_resets && zt_cycle >= reset_at) begin
          holding_core = 1'b1;
          holding_ret = (slept == PWR_OFF) && !ret_high_in_off;
        end

        // RUN follows the release of the resets
        if (gap_running && zt_cycle >= run_gap_end) begin
          gap_running = 1'b0;
          state = PWR_RUN;
          phase = 1;
          since = zt_cycle;
          request_hit_by_reset = 1'b0;
          run_kept = 1'b0;
          run_at = zt_cycle + 1;
          wake_measured = 1'b0;
          ready_seen = 1'b0;
        end

        if (resetting && zt_cycle >= reset_until) begin
          resetting = 1'b0;
          holding_core = 1'b0;
          holding_ret = 1'b0;
        end
      end

      // keep req up past the deny with another state
      if (hold_left != 0 && phase == 2) begin
        state = zt_pwr_state_e'(deny_state);
        hold_left--;
        req.req = 1'b1;
      end else begin
        hold_left = 0;
        req.req = (phase == 1);
      end
      req.state = state;

      // Change the state in the cycle the accept arrives, half a cycle before sample() takes
      // it. Only the port sees the new value, because the rules on the answer need the state
      // that was requested.
      if (accept_left == 0 && accept_state >= 0 && phase == 1 && vif.pwr_pctl_rsp[core].accept)
        accept_left = accept_hold;
      if (accept_left != 0 && phase != 0) begin
        accept_left--;
        req.req = 1'b1;
        req.state = zt_pwr_state_e'(accept_state);
      end else begin
        accept_left = 0;
      end
      vif.pctl_pwr_req[core] = req;
      if (holding_core) vif.core_rst_n[core] = 1'b0;
      if (holding_ret) vif.core_ret_rst_n[core] = 1'b0;
    endfunction

    virtual function bit idle();
      if (auto_wake && view != PV_AWAKE) return 1'b0;
      return phase == 0 && actions.size() == 0 && queue.size() == 0 && !gap_running && !resetting;
    endfunction

    function string summary();
      return $sformatf("sleeps RET=%0d OFF=%0d wakes=%0d resets=%0d accepted=%0d denied=%0d",
                       sleeps_ret, sleeps_off, wakes, resets, accepted, denied);
    endfunction
  endclass

  // Put a controller on every core of the build
  function automatic void install(zt_env env);
    zt_pwr_ctl ctl;
    for (int c = 0; c < env.cfg.cores; c++) begin
      ctl = new(env.vif, env.cfg, c, env);
      env.pwr[c] = ctl;
    end
  endfunction

  function automatic zt_pwr_ctl ctl_of(zt_env env, int unsigned core);
    zt_pwr_ctl ctl;
    if (!$cast(ctl, env.pwr[core])) $fatal(1, "core %0d has no power controller model", core);
    return ctl;
  endfunction

endpackage
