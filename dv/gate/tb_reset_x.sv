// Cluster leaves reset from unknown state

module tb_reset_x
  import zt_pkg::*;
#(
    parameter int unsigned CORES = CORES_DEFAULT,
    parameter int unsigned DTLB_ENTRIES = DTLB_ENTRIES_DEFAULT,
    parameter int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    parameter int unsigned SQ_DEPTH = SQ_DEPTH_DEFAULT,
    parameter int unsigned RESET_CYCLES = 16,
    parameter int unsigned CHECK_CYCLES = 200
);

  logic clk;
  logic rst_n;
  logic [CORES-1:0] core_rst_n;
  logic [CORES-1:0] core_ret_rst_n;
  zt_lookup_req_t [CORES-1:0][DTLB_PORTS-1:0] lsu_dtlb_req;
  logic [CORES-1:0][DTLB_PORTS-1:0] dtlb_lsu_ready;
  zt_lookup_rsp_t [CORES-1:0][DTLB_PORTS-1:0] dtlb_lsu_rsp;
  zt_miss_rsp_t [CORES-1:0] dtlb_lsu_miss_rsp;
  zt_lookup_req_t [CORES-1:0] ifu_itlb_req;
  logic [CORES-1:0] itlb_ifu_ready;
  zt_lookup_rsp_t [CORES-1:0] itlb_ifu_rsp;
  zt_miss_rsp_t [CORES-1:0] itlb_ifu_miss_rsp;
  zt_ctx_t [CORES-1:0] core_tlb_ctx;
  zt_fence_req_t [CORES-1:0] core_fence_req;
  logic [CORES-1:0] fence_core_ready;
  logic [CORES-1:0] fence_core_done;
  logic [CORES-1:0] ptw_mem_arvalid;
  logic [CORES-1:0] mem_ptw_arready;
  zt_axi_ar_t [CORES-1:0] ptw_mem_ar;
  logic [CORES-1:0] mem_ptw_rvalid;
  logic [CORES-1:0] ptw_mem_rready;
  zt_axi_r_t [CORES-1:0] mem_ptw_r;
  logic [CORES-1:0] ptw_mem_awvalid;
  logic [CORES-1:0] mem_ptw_awready;
  zt_axi_aw_t [CORES-1:0] ptw_mem_aw;
  logic [CORES-1:0] ptw_mem_wvalid;
  logic [CORES-1:0] mem_ptw_wready;
  zt_axi_w_t [CORES-1:0] ptw_mem_w;
  logic [CORES-1:0] mem_ptw_bvalid;
  logic [CORES-1:0] ptw_mem_bready;
  zt_axi_b_t [CORES-1:0] mem_ptw_b;
  zt_pmp_req_t [CORES-1:0] ptw_pmp_req;
  zt_pmp_rsp_t [CORES-1:0] pmp_ptw_rsp;
  zt_pwr_req_t [CORES-1:0] pctl_pwr_req;
  zt_pwr_rsp_t [CORES-1:0] pwr_pctl_rsp;
  zt_apb_req_t apb_hub_req;
  zt_apb_rsp_t hub_apb_rsp;

  zt_cluster #(
      .CORES(CORES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .WALK_CTX(WALK_CTX),
      .SQ_DEPTH(SQ_DEPTH)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_rst_n       (core_rst_n),
      .core_ret_rst_n   (core_ret_rst_n),
      .lsu_dtlb_req     (lsu_dtlb_req),
      .dtlb_lsu_ready   (dtlb_lsu_ready),
      .dtlb_lsu_rsp     (dtlb_lsu_rsp),
      .dtlb_lsu_miss_rsp(dtlb_lsu_miss_rsp),
      .ifu_itlb_req     (ifu_itlb_req),
      .itlb_ifu_ready   (itlb_ifu_ready),
      .itlb_ifu_rsp     (itlb_ifu_rsp),
      .itlb_ifu_miss_rsp(itlb_ifu_miss_rsp),
      .core_tlb_ctx     (core_tlb_ctx),
      .core_fence_req   (core_fence_req),
      .fence_core_ready (fence_core_ready),
      .fence_core_done  (fence_core_done),
      .ptw_mem_arvalid  (ptw_mem_arvalid),
      .mem_ptw_arready  (mem_ptw_arready),
      .ptw_mem_ar       (ptw_mem_ar),
      .mem_ptw_rvalid   (mem_ptw_rvalid),
      .ptw_mem_rready   (ptw_mem_rready),
      .mem_ptw_r        (mem_ptw_r),
      .ptw_mem_awvalid  (ptw_mem_awvalid),
      .mem_ptw_awready  (mem_ptw_awready),
      .ptw_mem_aw       (ptw_mem_aw),
      .ptw_mem_wvalid   (ptw_mem_wvalid),
      .mem_ptw_wready   (mem_ptw_wready),
      .ptw_mem_w        (ptw_mem_w),
      .mem_ptw_bvalid   (mem_ptw_bvalid),
      .ptw_mem_bready   (ptw_mem_bready),
      .mem_ptw_b        (mem_ptw_b),
      .ptw_pmp_req      (ptw_pmp_req),
      .pmp_ptw_rsp      (pmp_ptw_rsp),
      .pctl_pwr_req     (pctl_pwr_req),
      .pwr_pctl_rsp     (pwr_pctl_rsp),
      .apb_hub_req      (apb_hub_req),
      .hub_apb_rsp      (hub_apb_rsp)
  );

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Gather the control outputs, one name each
  localparam int unsigned OUTPUTS = CORES * (2 * DTLB_PORTS + 14) + 2;
  logic [OUTPUTS-1:0] control;
  string control_name[OUTPUTS];

  always_comb begin
    int unsigned n;
    n = 0;
    for (int unsigned c = 0; c < CORES; c++) begin
      for (int unsigned p = 0; p < DTLB_PORTS; p++) begin
        control[n] = dtlb_lsu_ready[c][p];
        control[n+1] = dtlb_lsu_rsp[c][p].valid;
        n += 2;
      end
      control[n] = dtlb_lsu_miss_rsp[c].valid;
      control[n+1] = itlb_ifu_ready[c];
      control[n+2] = itlb_ifu_rsp[c].valid;
      control[n+3] = itlb_ifu_miss_rsp[c].valid;
      control[n+4] = fence_core_ready[c];
      control[n+5] = fence_core_done[c];
      control[n+6] = ptw_mem_arvalid[c];
      control[n+7] = ptw_mem_rready[c];
      control[n+8] = ptw_pmp_req[c].valid;
      control[n+9] = pwr_pctl_rsp[c].accept;
      control[n+10] = pwr_pctl_rsp[c].deny;
      control[n+11] = ptw_mem_awvalid[c];
      control[n+12] = ptw_mem_wvalid[c];
      control[n+13] = ptw_mem_bready[c];
      n += 14;
    end
    control[n] = hub_apb_rsp.pready;
    control[n+1] = hub_apb_rsp.pslverr;
  end

  initial begin
    int unsigned n;
    n = 0;
    for (int unsigned c = 0; c < CORES; c++) begin
      for (int unsigned p = 0; p < DTLB_PORTS; p++) begin
        control_name[n] = $sformatf("dtlb_lsu_ready[%0d][%0d]", c, p);
        control_name[n+1] = $sformatf("dtlb_lsu_rsp[%0d][%0d].valid", c, p);
        n += 2;
      end
      control_name[n] = $sformatf("dtlb_lsu_miss_rsp[%0d].valid", c);
      control_name[n+1] = $sformatf("itlb_ifu_ready[%0d]", c);
      control_name[n+2] = $sformatf("itlb_ifu_rsp[%0d].valid", c);
      control_name[n+3] = $sformatf("itlb_ifu_miss_rsp[%0d].valid", c);
      control_name[n+4] = $sformatf("fence_core_ready[%0d]", c);
      control_name[n+5] = $sformatf("fence_core_done[%0d]", c);
      control_name[n+6] = $sformatf("ptw_mem_arvalid[%0d]", c);
      control_name[n+7] = $sformatf("ptw_mem_rready[%0d]", c);
      control_name[n+8] = $sformatf("ptw_pmp_req[%0d].valid", c);
      control_name[n+9] = $sformatf("pwr_pctl_rsp[%0d].accept", c);
      control_name[n+10] = $sformatf("pwr_pctl_rsp[%0d].deny", c);
      control_name[n+11] = $sformatf("ptw_mem_awvalid[%0d]", c);
      control_name[n+12] = $sformatf("ptw_mem_wvalid[%0d]", c);
      control_name[n+13] = $sformatf("ptw_mem_bready[%0d]", c);
      n += 14;
    end
    control_name[n] = "hub_apb_rsp.pready";
    control_name[n+1] = "hub_apb_rsp.pslverr";
  end

  // Hold every input but the clock unknown in reset, then drive each to its idle value
  initial begin
    int unsigned unknown;
    int unsigned unknown_cycles;
    rst_n = 1'b0;
    core_rst_n = '0;
    core_ret_rst_n = '0;
    lsu_dtlb_req = 'x;
    ifu_itlb_req = 'x;
    core_tlb_ctx = 'x;
    core_fence_req = 'x;
    mem_ptw_arready = 'x;
    mem_ptw_rvalid = 'x;
    mem_ptw_r = 'x;
    mem_ptw_awready = 'x;
    mem_ptw_wready = 'x;
    mem_ptw_bvalid = 'x;
    mem_ptw_b = 'x;
    pmp_ptw_rsp = 'x;
    pctl_pwr_req = 'x;
    apb_hub_req = 'x;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release every input at a known idle value, as the core, memory, PMP checker, power
    // controller and APB requester drive known levels. Zero is idle on each port.
    @(negedge clk);
    lsu_dtlb_req = '0;
    ifu_itlb_req = '0;
    core_tlb_ctx = '0;
    core_fence_req = '0;
    mem_ptw_arready = '0;
    mem_ptw_rvalid = '0;
    mem_ptw_r = '0;
    mem_ptw_awready = '0;
    mem_ptw_wready = '0;
    mem_ptw_bvalid = '0;
    mem_ptw_b = '0;
    pmp_ptw_rsp = '0;
    pctl_pwr_req = '0;
    apb_hub_req = '0;
    rst_n = 1'b1;
    core_rst_n = '1;
    core_ret_rst_n = '1;
    $display("[%0t] reset released, checking %0d control outputs for %0d cycles", $time, OUTPUTS,
             CHECK_CYCLES);
    for (int unsigned i = 0; i < OUTPUTS; i++) $display("  reads %s", control_name[i]);

    // Check the control outputs in the middle of each cycle
    unknown = 0;
    unknown_cycles = 0;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        for (int unsigned i = 0; i < OUTPUTS; i++) begin
          if ($isunknown(control[i]) && unknown < 20) begin
            $display("[%0t] cycle %0d after reset: %s is %b", $time, cycle, control_name[i],
                     control[i]);
            unknown++;
          end
        end
      end
    end
    if (unknown_cycles != 0) begin
      $error("control outputs were unknown in %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
      $fatal(1, "reset from X failed");
    end
    $display("PASS reset_x outputs=%0d cycles=%0d", OUTPUTS, CHECK_CYCLES);
    $finish;
  end

endmodule
