// Directed walk-kill tests

package zt_dir_kill;
  import zt_pkg::*;
  import zt_ref_pkg::*;
  import zt_tb_pkg::*;
  import zt_dir_base::*;
  import zt_walk_base::*;

  // Reads of a cold Sv39 walk
  localparam int unsigned SV39_READS = 3;

  // DR-17: DR-1 with the walk protected. Two fences kill the walk under the old root, then
  // software writes satp with a new root and the same ASID and fences again. The third fence
  // waits for the protected walk, which answers its load and fills nothing. The two kills use
  // address fences, because an ASID fence sweeps the L2 for longer than a walk takes.
  class zt_dir_asid_reuse_protected extends zt_walk_test;
    virtual function string name();
      return "dir_asid_reuse_protected";
    endfunction

    static function zt_test_base make();
      zt_dir_asid_reuse_protected test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space old_space;
      zt_space new_space_;
      zt_fence_t fence;
      logic [63:0] va;
      longint unsigned killed_before;
      longint unsigned killed_after;
      longint unsigned started;
      int unsigned delays[6] = '{14, 20, 28, 40, 55, 75};
      set_prefetch(1'b0);
      old_space = new_space(MODE_SV39, 16'h0005);
      new_space_ = new_space(MODE_SV39, 16'h0005);
      map_reuse_pages(old_space, new_space_, 6, PPN_W'(32'h36_0000), PPN_W'(32'h37_0000));

      foreach (delays[i]) begin
        va = region_va(i);
        use_ctx(0, plain_ctx(old_space));
        wait_cycles(2);
        counter_read(0, CNT_WALKS_KILLED, killed_before);

        // kill the walk of one load twice under the old root
        lookup(0, 0, va + 64'h80, ACC_LOAD);
        wait_cycles(delays[i]);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, 16'h0005));
        wait_cycles(delays[i] / 2);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, 16'h0005));

        // switch to the new root with the same ASID, then fence
        use_ctx(0, plain_ctx(new_space_));
        unique case (i % 3)
          0: fence = make_fence(FENCE_SFENCE_VMA, 1'b0);
          1: fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, 0, 1'b1, 16'h0005);
          default: fence = make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, va, 1'b1, 16'h0005);
        endcase
        started = zt_cycle;
        fence_wait(0, fence);
        zt_info($sformatf("walk killed twice after %0d cycles, then %s took %0d cycles",
                          delays[i], fence_text(fence), zt_cycle - started));
        require(zt_cycle - started > cfg.mem_latency,
                "the fence after the satp write did not wait for the protected walk");
        settle();

        // two kills counted, and none by the third fence, which found the walk protected
        counter_read(0, CNT_WALKS_KILLED, killed_after);
        require(killed_after - killed_before == 2,
                $sformatf("%0d fence starts killed walks, expected the two before the switch",
                          killed_after - killed_before));

        // both pages must now come from the new root
        lookup_reuse_pages(0, va);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
      end
    endtask
  endclass

  // An address fence kills only walks that can still produce the fenced page. A fence of the
  // same ASID to a page in another 1 GiB region leaves the walk running, so it counts no kill,
  // the walk reads each level once, and its result is filled. A fence to the walk's own page
  // kills it.
  class zt_dir_kill_other_page extends zt_walk_test;
    virtual function string name();
      return "dir_kill_other_page";
    endfunction

    static function zt_test_base make();
      zt_dir_kill_other_page test = new();
      return test;
    endfunction
    static bit registered = zt_test_registry::add(make());

    virtual task run();
      zt_space space;
      logic [63:0] va;
      logic [63:0] fenced;
      bit same_page;
      longint unsigned killed_before;
      longint unsigned killed_after;
      longint unsigned reads_before;
      longint unsigned reads_walk;
      longint unsigned reads_again;
      int unsigned delays[11] = '{1, 12, 30, 55, 80, 110, 12, 30, 55, 80, 110};
      set_prefetch(1'b0);
      space = new_space(MODE_SV39, 16'h0007);
      for (int i = 0; i < 11; i++) begin
        void'(map_page(space, 64'h10_0000_0000 + 64'(i) * 64'h4000_0000, PPN_W'(32'h38_0000 + i)));
      end
      use_ctx(0, plain_ctx(space));
      wait_cycles(2);

      // The walk of a miss reaches the walker a few cycles after the lookup, so the fences to the
      // walk's own page start no earlier than 12 cycles after it
      foreach (delays[i]) begin
        same_page = (i >= 6);
        va = 64'h10_0000_0000 + 64'(i) * 64'h4000_0000;
        fenced = same_page ? va : 64'h7_0000_0000 + 64'(i) * 64'h1000;
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0));
        settle();
        counter_read(0, CNT_WALKS_KILLED, killed_before);
        reads_before = ar_reads(0);

        // start a cold walk and fence one page of its ASID while it runs
        lookup(0, 0, va + 64'h40, ACC_LOAD);
        wait_cycles(delays[i]);
        fence_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, fenced, 1'b1, 16'h0007));
        settle();
        counter_read(0, CNT_WALKS_KILLED, killed_after);
        reads_walk = ar_reads(0) - reads_before;

        // look the page up again, a hit when the walk filled it
        lookup(0, 0, va + 64'h48, ACC_LOAD);
        settle();
        reads_again = ar_reads(0) - reads_before - reads_walk;
        zt_info($sformatf("fence to %h %0d cycles into the walk of %h: %0d kills, %0d reads, %0d more",
                          fenced, delays[i], va, killed_after - killed_before, reads_walk,
                          reads_again));
        if (same_page) begin
          require(killed_after - killed_before == 1, "a fence to the walk's page killed no walk");
          require(reads_walk > SV39_READS, "a killed walk did not walk again");
          require(reads_again == SV39_READS, "a killed walk's result was filled");
        end else begin
          require(killed_after == killed_before, "a fence to another page killed a walk");
          require(reads_walk == SV39_READS, "a walk left running read a level twice");
          require(reads_again == 0, "the result of a walk left running was not filled");
        end
      end
    endtask
  endclass

endpackage
