// Random power cycling tests

package zt_rand_power;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_tb_tests::*;
  import zt_tb_pwr::*;

  // Random traffic and edits while every core sleeps, wakes and resets at random
  class zt_test_pwr_random extends zt_test_random;
    int unsigned event_rate = 3;
    int unsigned status_every = 701;
    bit issued_bcast[CORES_MAX];
    longint unsigned status_reads;

    virtual function string name();
      return "pwr_random";
    endfunction

    static function zt_test_base make();
      zt_test_pwr_random test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    function zt_pwr_ctl ctl(int unsigned core);
      return ctl_of(env, core);
    endfunction

    virtual function void build();
      super.build();
      pwr_rate = 0;
      void'($value$plusargs("event_rate=%d", event_rate));
      for (int c = 0; c < cfg.cores; c++) begin
        ctl(c).sleep_min = 10;
        ctl(c).sleep_max = 500;
        ctl(c).reset_delay_max = 6;
        ctl(c).run_gap_min = 1;
        ctl(c).run_gap_max = 12;
      end
    endfunction

    // One power event on an awake core with nothing queued
    function void power_event(int unsigned core);
      zt_pwr_ctl handle;
      int unsigned pick;
      handle = ctl(core);
      if (handle.view != PV_AWAKE || !handle.idle()) return;
      pick = $urandom_range(99);
      handle.ret_high_in_off = 1'b0;
      if (pick < 35) begin
        handle.sleep(PWR_RET);
      end else if (pick < 50) begin
        handle.sleep(PWR_OFF);
      end else if (pick < 60) begin
        handle.ret_high_in_off = 1'b1;
        handle.sleep(PWR_OFF);
      end else if (pick < 66) begin
        handle.request(PWR_RUN, 0);
      end else if (pick < 80) begin
        handle.reset($urandom_range(2, 60), 1'b0);
      end else if (pick < 92) begin
        handle.reset($urandom_range(2, 60), 1'b1);
      end else begin
        // a sleep request cut by a reset a few cycles later
        handle.sleep(PWR_RET);
        env.core_hold[core] = $urandom_range(4, 30);
      end
    endfunction

    // Compare CORE_STATUS.STATE with a sleep that lasts through the read
    task check_status(int unsigned core);
      zt_pwr_ctl handle;
      longint unsigned changes;
      zt_pwr_view_e seen_view;
      logic [APB_DATA_W-1:0] data;
      bit error;
      zt_core_status_t status;
      handle = ctl(core);
      seen_view = handle.view;
      changes = handle.view_changes;
      if (!handle.asleep()) return;
      apb_read(CORE_STATUS_BASE + APB_ADDR_W'(4 * core), data, error);
      if (handle.view_changes != changes || handle.view != seen_view) return;
      status = decode_core_status(data);
      status_reads++;
      if (error) zt_error($sformatf("CORE_STATUS[%0d] answered PSLVERR", core));
      else if (status.state != ((seen_view == PV_ASLEEP_RET) ? CS_ASLEEP_RET : CS_ASLEEP_OFF))
        zt_error($sformatf("CORE_STATUS[%0d].STATE %0d while the core sleeps in %s", core,
                           status.state, seen_view.name()));
      else if (status.count > cfg.sq_depth)
        zt_error($sformatf("CORE_STATUS[%0d].SQ_COUNT %0d above SQ_DEPTH %0d", core,
                           status.count, cfg.sq_depth));
    endtask

    virtual task at_cycle(int unsigned cycle);
      for (int c = 0; c < cfg.cores; c++)
        if (env.fence[c].busy && env.fence[c].active.broadcast) issued_bcast[c] = 1'b1;
      if (per_mille(event_rate)) power_event($urandom_range(cfg.cores - 1));
      if (cycle % status_every == 0) check_status($urandom_range(cfg.cores - 1));
    endtask

    virtual task finish();
      int unsigned issuers;
      super.finish();
      issuers = 0;
      for (int c = 0; c < cfg.cores; c++) begin
        zt_info($sformatf("core %0d power: %s", c, ctl(c).summary()));
        issuers += issued_bcast[c];
        if (ctl(c).sleeps_ret + ctl(c).sleeps_off + ctl(c).resets == 0)
          zt_info($sformatf("core %0d never slept or reset in this run", c));
      end
      zt_info($sformatf("%0d of %0d cores issued broadcasts, %0d status reads compared", issuers,
                        cfg.cores, status_reads));
      zt_info($sformatf("%0d register accesses waited for earlier transfers", apb_waits));
      if ($test$plusargs("need_apb_wait") && apb_waits == 0)
        zt_error("no register access waited for an earlier transfer");
      if (issuers != cfg.cores && cfg.cores > 1)
        zt_error($sformatf("only %0d of %0d cores issued a broadcast", issuers, cfg.cores));
    endtask
  endclass

endpackage
