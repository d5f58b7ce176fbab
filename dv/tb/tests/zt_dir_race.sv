// Directed tests of testbench races

package zt_dir_race;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;
  import zt_tb_pwr::*;
  import zt_tb_regs::REG_ID;
  import zt_tb_regs::ID_VALUE;

  // CORE_STATUS of an awake, idle core with no overflows
  localparam logic [31:0] STATUS_AWAKE_IDLE = 32'h0000_0010;

  // A CORE_STATUS read issued while another read is queued or in flight. The earlier read is
  // queued 0 to 4 cycles before the status read, to a hub register and to a counter bank, so that
  // the status read meets it queued, in its first access cycle and in its wait state. The status
  // read must wait for it and take its own answer.
  class zt_race_apb_queued extends zt_dir_test;
    virtual function string name();
      return "race_apb_queued";
    endfunction

    static function zt_test_base make();
      zt_race_apb_queued test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      logic [APB_ADDR_W-1:0] first;
      logic [APB_DATA_W-1:0] data;
      bit error;
      longint unsigned waits;
      int unsigned met_queued;
      int unsigned met_wait;
      int unsigned met_access;
      string when;

      // no idle gaps, so that each lag puts the earlier transfer in a known phase
      env.apb.gap_max = 0;
      met_queued = 0;
      met_wait = 0;
      met_access = 0;
      for (int target = 0; target < 2; target++) begin
        first = (target != 0) ? bank_addr(0, BANK_PREF_INTERVAL) : REG_ID;
        for (int lag = 0; lag <= 4; lag++) begin
          for (int c = 0; c < cfg.cores; c++) begin
            wait_cycles(3);

            // queue the earlier read the way the random tests do, then the status read
            env.apb.read(first);
            wait_cycles(lag);
            if (env.apb.phase == 0 && env.apb.queue.size() != 0) begin
              met_queued++;
              when = "queued";
            end else if (env.apb.phase != 0 && zt_cycle - env.apb.since <= 1) begin
              met_access++;
              when = "in its first access cycle";
            end else if (env.apb.phase != 0) begin
              met_wait++;
              when = "in its wait state";
            end else begin
              when = "done";
            end
            waits = apb_waits;
            apb_read(CORE_STATUS_BASE + APB_ADDR_W'(4 * c), data, error);
            zt_info($sformatf("read of %h %0d cycles ahead was %s, CORE_STATUS[%0d] read %h", first,
                              lag, when, c, data));
            if (when != "done")
              require(apb_waits == waits + 1,
                      $sformatf("CORE_STATUS[%0d] read did not wait for the read of %h %s", c,
                                first, when));
            require(!error, $sformatf("CORE_STATUS[%0d] answered PSLVERR", c));
            require((data & 32'h0001_3F77) == STATUS_AWAKE_IDLE,
                    $sformatf("CORE_STATUS[%0d] read %h behind a read of %h %s, expected %h", c,
                              data, first, when, STATUS_AWAKE_IDLE));
          end
        end
      end

      // every phase of the earlier transfer must have been met, or the race was not built
      zt_info($sformatf("earlier read met queued %0d times, in its first access cycle %0d, in its wait state %0d",
                        met_queued, met_access, met_wait));
      require(met_queued != 0 && met_access != 0 && met_wait != 0,
              "the status reads did not meet the earlier read in every phase");

      // the earlier read still answers with its own value
      apb_read(REG_ID, data, error);
      require(!error && data == ID_VALUE, $sformatf("ID read %h", data));
    endtask
  endclass

  // A RUN request raised at every cycle from the end of a reset without a handshake until well
  // after the core's ports have opened. The power controller model rules on each answer: a RUN
  // that the agent takes while the core still wakes is accepted in the first AWAKE cycle, and a
  // later one is denied, with either answer allowed only when the ports opened within a cycle of
  // the agent taking the request. The sweep ends three offsets after the request stopped meeting
  // the wake, so it follows the wake whatever its length, and it must have met the wake, seen
  // both answers and put the agent's take within a cycle of the ports opening.
  virtual class zt_race_run_waking_base extends zt_dir_test;
    localparam int unsigned MAX_OFFSET = 80;
    localparam int unsigned HOLD = 6;

    int unsigned accepted_waking;
    int unsigned denied_waking;
    int unsigned at_edge;
    int unsigned past_wake;
    zt_space space;

    // Ends the reset of the given round and returns when it has ended
    pure virtual task reset_round(int unsigned round);

    pure virtual function int unsigned core_count();

    virtual function void build();
      space = new_space(MODE_SV39, 16'h0091);
      for (int c = 0; c < cfg.cores; c++) use_ctx(c, plain_ctx(space), space);
    endfunction

    task run_round(int unsigned offset);
      longint unsigned count[CORES_MAX];
      longint unsigned limit;
      int margin;
      bit waking;
      for (int c = 0; c < core_count(); c++) ctl(c).auto_wake = 1'b0;
      reset_round(offset);
      wait_cycles(offset);
      for (int c = 0; c < core_count(); c++) begin
        count[c] = ctl(c).answers;
        ctl(c).request(PWR_RUN, -1);
      end

      // wait for every answer and for the ports to open
      limit = zt_cycle + cfg.watchdog;
      for (int c = 0; c < core_count(); c++)
        while (ctl(c).answers == count[c] || ctl(c).phase != 0 || ctl(c).reset_waking) begin
          if (zt_cycle > limit) $fatal(1, "watchdog: core %0d RUN at offset %0d not answered", c,
                                       offset);
          wait_cycles(1);
        end

      for (int c = 0; c < core_count(); c++) begin
        waking = ctl(c).raised_waking;
        margin = int'(ctl(c).reset_open_at) - int'(ctl(c).since + 3);
        zt_info($sformatf("offset %0d core %0d: RUN %s, %s, ports opened %0d cycles after the agent took it",
                          offset, c, waking ? "met the wake" : "after the wake",
                          ctl(c).last_accept ? "accepted" : "denied", margin));
        if (waking) begin
          if (ctl(c).last_accept) accepted_waking++;
          else denied_waking++;
          if (margin == 0 || margin == 1) at_edge++;
        end
      end
      if (!ctl(0).raised_waking) past_wake++;
      else past_wake = 0;
      wait_cycles(8);
    endtask

    virtual task run();
      int unsigned offset;
      accepted_waking = 0;
      denied_waking = 0;
      at_edge = 0;
      past_wake = 0;
      offset = 0;
      while (past_wake < 3 && offset <= MAX_OFFSET) begin
        run_round(offset);
        offset++;
      end
      zt_info($sformatf("%0d offsets: RUN met the wake and was accepted %0d times, denied %0d times, taken within a cycle of the ports opening %0d times",
                        offset, accepted_waking, denied_waking, at_edge));
      require(offset <= MAX_OFFSET, $sformatf("RUN still met the wake %0d cycles after the reset",
                                              MAX_OFFSET));
      require(accepted_waking != 0, "no RUN raised during the wake was accepted");
      require(at_edge != 0, "no RUN was taken within a cycle of the ports opening");
      require(past_wake != 0, "no RUN came after the wake");
    endtask
  endclass

  // The reset without a handshake is a slice reset of core 0
  class zt_race_run_waking_core extends zt_race_run_waking_base;
    virtual function string name();
      return "race_run_waking_core";
    endfunction

    static function zt_test_base make();
      zt_race_run_waking_core test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function int unsigned core_count();
      return 1;
    endfunction

    virtual task reset_round(int unsigned round);
      longint unsigned limit;
      ctl(0).reset(HOLD, (round % 2) != 0);
      limit = zt_cycle + cfg.watchdog;
      wait_cycles(1);
      while (ctl(0).resetting || ctl(0).view != PV_AWAKE || !env.vif.core_rst_n[0]) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: core 0 reset did not end");
        wait_cycles(1);
      end
    endtask
  endclass

  // The reset is a cluster reset, after which every core wakes as from OFF
  class zt_race_run_waking_cluster extends zt_race_run_waking_base;
    virtual function string name();
      return "race_run_waking_cluster";
    endfunction

    static function zt_test_base make();
      zt_race_run_waking_cluster test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual function int unsigned core_count();
      return cfg.cores;
    endfunction

    virtual task reset_round(int unsigned round);
      longint unsigned limit;
      env.cluster_hold = HOLD;
      limit = zt_cycle + cfg.watchdog;
      wait_cycles(1);
      while (!env.vif.rst_n) begin
        if (zt_cycle > limit) $fatal(1, "watchdog: cluster reset did not end");
        wait_cycles(1);
      end
    endtask
  endclass

endpackage
