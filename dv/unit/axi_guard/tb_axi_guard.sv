// AXI guard unit testbench

module tb_axi_guard;
  import zt_pkg::*;

  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam int unsigned MEM_LATENCY = 40;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0] addr;
    int due;
  } read_t;

  logic clk;
  logic rst_n;
  logic slice_clamp;
  logic ptw_guard_arvalid;
  logic guard_ptw_arready;
  zt_axi_ar_t ptw_guard_ar;
  logic guard_ptw_rvalid;
  logic ptw_guard_rready;
  zt_axi_r_t guard_ptw_r;
  logic guard_mem_arvalid;
  logic mem_guard_arready;
  zt_axi_ar_t guard_mem_ar;
  logic mem_guard_rvalid;
  logic guard_mem_rready;
  zt_axi_r_t mem_guard_r;
  logic guard_discard;
  logic discard_clear;

  zt_axi_guard u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_clamp      (slice_clamp),
      .ptw_guard_arvalid(ptw_guard_arvalid),
      .guard_ptw_arready(guard_ptw_arready),
      .ptw_guard_ar     (ptw_guard_ar),
      .guard_ptw_rvalid (guard_ptw_rvalid),
      .ptw_guard_rready (ptw_guard_rready),
      .guard_ptw_r      (guard_ptw_r),
      .guard_mem_arvalid(guard_mem_arvalid),
      .mem_guard_arready(mem_guard_arready),
      .guard_mem_ar     (guard_mem_ar),
      .mem_guard_rvalid (mem_guard_rvalid),
      .guard_mem_rready (guard_mem_rready),
      .mem_guard_r      (mem_guard_r),
      .guard_discard    (guard_discard),
      .discard_clear    (discard_clear)
  );

  string test_name;
  int cycle;
  int max_cycles;
  int errors;
  int arready_percent;
  int jitter;
  int slow_id;
  int slow_extra;
  bit traffic;
  bit traffic_owned;

  // Slice model: one read per ID, forgotten when the slice resets
  bit slice_open[IDS];
  logic [PA_W-1:0] slice_addr[IDS];
  logic [PA_W-1:0] next_addr;
  int issued;
  int delivered;
  int discarded;
  int blocked_cycles;

  read_t reads[$];
  int memory_open;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [63:0] tag_of(input logic [PA_W-1:0] addr);
    return {8'hA5, addr};
  endfunction

  // Pick an ID the slice has no read on
  function automatic int free_id();
    int start;
    start = $urandom_range(IDS - 1, 0);
    for (int step = 0; step < IDS; step++) begin
      int id;
      id = (start + step) % IDS;
      if (!slice_open[id]) return id;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // slice: AR handshake, then beats
      if (ptw_guard_arvalid && guard_ptw_arready) begin
        slice_open[ptw_guard_ar.id] = 1;
        slice_addr[ptw_guard_ar.id] = ptw_guard_ar.addr;
        issued++;
      end
      if (ptw_guard_arvalid && !guard_ptw_arready && !slice_clamp) blocked_cycles++;
      if (guard_ptw_rvalid) begin
        if (slice_clamp) fail("beat delivered while clamped");
        if (!slice_open[guard_ptw_r.id]) begin
          fail($sformatf("beat on ID %0d that the slice did not issue", guard_ptw_r.id));
        end else if (guard_ptw_r.data !== tag_of(slice_addr[guard_ptw_r.id])) begin
          fail($sformatf(
               "beat on ID %0d carries data %h of another read", guard_ptw_r.id, guard_ptw_r.data));
        end
        slice_open[guard_ptw_r.id] = 0;
        delivered++;
      end

      // slice presents a new AR when it has a free ID, keeps a stalled one, and drops it in reset
      if (traffic || traffic_owned) begin
        if (slice_clamp) begin
          ptw_guard_arvalid <= 1'b0;
        end else if (!(ptw_guard_arvalid && !guard_ptw_arready)) begin
          int id;
          id = free_id();
          if (traffic && id >= 0 && $urandom_range(3, 0) != 0) begin
            ptw_guard_arvalid <= 1'b1;
            ptw_guard_ar <= '0;
            ptw_guard_ar.id <= AXI_ID_W'(id);
            ptw_guard_ar.addr <= next_addr;
            ptw_guard_ar.size <= 3'd3;
            ptw_guard_ar.burst <= 2'b01;
            next_addr = next_addr + 8;
          end else begin
            ptw_guard_arvalid <= 1'b0;
          end
        end
        traffic_owned = traffic || (ptw_guard_arvalid && !guard_ptw_arready && !slice_clamp);
      end

      // memory
      if (guard_mem_arvalid && mem_guard_arready) begin
        read_t rd;
        rd.id   = guard_mem_ar.id;
        rd.addr = guard_mem_ar.addr;
        rd.due  = cycle + MEM_LATENCY + ((jitter > 0) ? $urandom_range(jitter, 0) : 0);
        if (int'(rd.id) == slow_id) rd.due += slow_extra;
        reads.push_back(rd);
      end
      mem_guard_arready <= ($urandom_range(99, 0) < arready_percent);
      mem_guard_rvalid  <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (reads[i]) if (reads[i].due <= cycle + 1) due.push_back(i);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1, 0)];
          mem_guard_rvalid <= 1'b1;
          mem_guard_r.id   <= reads[pick].id;
          mem_guard_r.data <= tag_of(reads[pick].addr);
          mem_guard_r.resp <= AXI_RESP_OKAY;
          mem_guard_r.last <= 1'b1;
          reads.delete(pick);
        end
      end
      memory_open = reads.size();

      if (cycle > max_cycles) begin
        $error("cycle watchdog expired");
        $finish;
      end
    end
  end

  // The slice forgets its reads when it resets
  task automatic slice_reset(input int clamp_cycles);
    @(posedge clk);
    slice_clamp <= 1'b1;
    repeat (3) @(posedge clk);
    for (int id = 0; id < IDS; id++) slice_open[id] = 0;
    repeat (clamp_cycles) @(posedge clk);
    slice_clamp <= 1'b0;
  endtask

  task automatic drain();
    repeat (2) @(posedge clk);
    while (reads.size() > 0 || guard_mem_arvalid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Random traffic with back-pressure
  task automatic test_traffic();
    traffic = 1;
    repeat (3000) @(posedge clk);
    traffic = 0;
    drain();
    if (guard_discard) fail("discard flag set without a reset");
    if (delivered != issued) fail($sformatf("%0d beats for %0d reads", delivered, issued));
  endtask

  // Slice resets in mid-traffic, one with an AR stalled at the memory
  task automatic test_reset();
    traffic = 1;
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(200, 20)) @(posedge clk);
      if (round % 2 == 0) begin
        arready_percent = 0;
        while (!guard_mem_arvalid) @(posedge clk);
        $display("[%0d] round %0d: reset with an AR stalled and %0d reads open", cycle, round,
                 memory_open);
        fork
          begin
            repeat (6) @(posedge clk);
            arready_percent = 70;
          end
        join_none
      end else begin
        $display("[%0d] round %0d: reset with %0d reads open", cycle, round, memory_open);
      end
      slice_reset($urandom_range(30, 1));
    end
    traffic = 0;
    drain();
    $display("[%0d] %0d reads issued, %0d beats delivered, %0d blocked cycles", cycle, issued,
             delivered, blocked_cycles);
    if (!guard_discard) fail("discard flag not set");
    for (int id = 0; id < IDS; id++)
      if (slice_open[id]) fail($sformatf("ID %0d never answered", id));
  endtask

  // An ID whose old read is slow stays blocked after the reset; others go at once
  task automatic test_reuse();
    int accept_cycle;
    slow_id = 3;
    slow_extra = 100;
    ptw_guard_arvalid <= 1'b1;
    ptw_guard_ar <= '0;
    ptw_guard_ar.id <= 3'd3;
    ptw_guard_ar.addr <= 56'h1000;
    @(posedge clk);
    while (!guard_ptw_arready) @(posedge clk);
    ptw_guard_arvalid <= 1'b0;
    repeat (5) @(posedge clk);
    slice_reset(4);
    $display("[%0d] clamp dropped; ID 3 and ID 4 presented in the first cycle", cycle);
    ptw_guard_arvalid <= 1'b1;
    ptw_guard_ar.id   <= 3'd4;
    ptw_guard_ar.addr <= 56'h2000;
    #1;
    if (!(ptw_guard_arvalid && guard_ptw_arready)) fail("free ID 4 not taken in the first cycle");
    @(posedge clk);
    ptw_guard_ar.id   <= 3'd3;
    ptw_guard_ar.addr <= 56'h3000;
    accept_cycle = -1;
    while (accept_cycle < 0) begin
      @(posedge clk);
      #1;
      if (guard_ptw_arready) accept_cycle = cycle;
    end
    @(posedge clk);
    ptw_guard_arvalid <= 1'b0;
    $display("[%0d] ID 3 taken after %0d blocked cycles", cycle, blocked_cycles);
    if (blocked_cycles < 90) fail("ID 3 was not held back until its old read returned");
    drain();
    if (!guard_discard) fail("old beat of ID 3 not recorded as discarded");
    if (delivered != 2) fail($sformatf("%0d beats delivered, expected 2", delivered));

    // Clear the sticky flag, then see it stay clear
    @(posedge clk);
    discard_clear <= 1'b1;
    @(posedge clk);
    discard_clear <= 1'b0;
    repeat (3) @(posedge clk);
    if (guard_discard) fail("discard flag did not clear");
    traffic = 1;
    repeat (300) @(posedge clk);
    traffic = 0;
    drain();
    if (guard_discard) fail("discard flag set again without a reset");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
    errors = 0;
    cycle = 0;
    arready_percent = 70;
    jitter = 30;
    slow_id = -1;
    slow_extra = 0;
    traffic = 0;
    traffic_owned = 0;
    next_addr = 56'h10_0000;
    slice_clamp = 1'b0;
    ptw_guard_arvalid = 1'b0;
    ptw_guard_ar = '0;
    ptw_guard_rready = 1'b1;
    mem_guard_arready = 1'b0;
    mem_guard_rvalid = 1'b0;
    mem_guard_r = '0;
    discard_clear = 1'b0;
    for (int id = 0; id < IDS; id++) slice_open[id] = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $display("[%0d] test %s", cycle, test_name);
    unique case (test_name)
      "traffic": test_traffic();
      "reset":   test_reset();
      "reuse":   test_reuse();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase
    $display("[%0d] %0d reads issued, %0d beats delivered", cycle, issued, delivered);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
