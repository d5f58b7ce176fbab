// Counter bank testbench

module tb_perf;
  import zt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned COUNTERS = 16;

  // Register map as documented
  localparam logic [7:0] REG_CTRL = 8'h80;
  localparam logic [7:0] REG_PREF_THRESHOLD = 8'h84;
  localparam logic [7:0] REG_PREF_INTERVAL = 8'h88;
  localparam logic [7:0] REG_PREF_STATUS = 8'h8C;
  localparam logic [31:0] CTRL_RESET = 32'h0000_0101;
  localparam logic [31:0] THRESHOLD_RESET = 32'h0007_C040;
  localparam logic [31:0] INTERVAL_RESET = 32'h0000_0400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zt_event_t slice_perf_event = '0;
  logic hub_perf_overflow = 1'b0;
  zt_bank_req_t hub_perf_req = '0;
  zt_bank_rsp_t perf_hub_rsp;
  zt_pref_cfg_t perf_slice_pref_cfg;

  zt_perf u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .slice_perf_event   (slice_perf_event),
      .hub_perf_overflow  (hub_perf_overflow),
      .hub_perf_req       (hub_perf_req),
      .perf_hub_rsp       (perf_hub_rsp),
      .perf_slice_pref_cfg(perf_slice_pref_cfg)
  );

  always #5 clk = ~clk;

  string test_name;
  int cycle;
  int errors;
  int reads;
  int writes;
  int event_rate;
  bit atomic_events;

  // reference model
  logic [PERF_W-1:0] model_count[COUNTERS];
  logic model_enable;
  logic model_pref_enable;
  logic [7:0] model_accuracy_low;
  logic [7:0] model_accuracy_high;
  logic [7:0] model_reads_high;
  logic [15:0] model_interval;
  logic [1:0] model_level;
  logic [15:0] model_hold;
  int model_hold_index;
  logic model_hold_valid;
  logic [15:0] model_pending;
  int model_pending_index;
  logic model_pending_valid;
  int model_load_index;
  logic [PERF_W-1:0] model_load_value;
  logic expect_valid;
  logic expect_error;
  logic [31:0] expect_data;
  logic [31:0] last_rdata;
  logic last_error;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    for (int n = 0; n < COUNTERS; n++) model_count[n] = '0;
    model_enable = 1'b1;
    model_pref_enable = 1'b1;
    model_accuracy_low = 8'd64;
    model_accuracy_high = 8'd192;
    model_reads_high = 8'd7;
    model_interval = 16'd1024;
    model_level = 2'd0;
    model_hold = '0;
    model_hold_index = 0;
    model_hold_valid = 1'b0;
    model_pending = '0;
    model_pending_index = 0;
    model_pending_valid = 1'b0;
    expect_valid = 1'b0;
  endfunction

  // Counter events of the cycle as the documented numbering
  function automatic logic [COUNTERS-1:0] model_events();
    logic [COUNTERS-1:0] bump;
    bump = '0;
    bump[0] = slice_perf_event.demand_walk;
    bump[1] = slice_perf_event.prefetch_walk;
    bump[2] = slice_perf_event.demand_read;
    bump[3] = slice_perf_event.prefetch_read;
    bump[4+int'(slice_perf_event.throttle)] = 1'b1;
    bump[8] = hub_perf_overflow;
    bump[9] = slice_perf_event.l1d_miss;
    bump[10] = slice_perf_event.l1i_miss;
    bump[11] = slice_perf_event.l2_miss;
    bump[12] = slice_perf_event.fence_done;
    bump[13] = slice_perf_event.walk_killed;
    bump[14] = slice_perf_event.atomic;
    bump[15] = |slice_perf_event.atomic_mismatch;
    return bump;
  endfunction

  // Amount a counter adds in the cycle: counter 15 adds every mismatch of the cycle
  function automatic logic [PERF_W-1:0] model_amount(input int n, input logic [COUNTERS-1:0] bump);
    if (n == 15) return PERF_W'(slice_perf_event.atomic_mismatch);
    return PERF_W'(bump[n]);
  endfunction

  // Answer of one access, and the register updates it makes
  function automatic void model_access(input zt_bank_req_t req, output logic error,
                                       output logic [31:0] data, output logic clear);
    int offset;
    offset = int'(req.offset);
    error = 1'b0;
    data = '0;
    clear = 1'b0;
    if (offset < 8 * COUNTERS && offset % 4 == 0) begin
      int index;
      index = offset / 8;
      if (req.write) begin
        logic [15:0] high;
        logic [31:0] low;
        logic hit;
        hit = model_pending_valid && model_pending_index == index;
        high = hit ? model_pending : model_count[index][47:32];
        low = model_count[index][31:0];
        if (offset % 8 == 0) begin
          for (int b = 0; b < 4; b++) if (req.strb[b]) low[8*b+:8] = req.wdata[8*b+:8];
          model_load_index = index;
          model_load_value = {high, low};
          if (hit) model_pending_valid = 1'b0;
          model_hold_valid = 1'b0;
        end else begin
          for (int b = 0; b < 2; b++) if (req.strb[b]) high[8*b+:8] = req.wdata[8*b+:8];
          model_pending = high;
          model_pending_index = index;
          model_pending_valid = 1'b1;
        end
      end else if (offset % 8 == 0) begin
        data = model_count[index][31:0];
        model_hold = model_count[index][47:32];
        model_hold_index = index;
        model_hold_valid = 1'b1;
      end else begin
        data = (model_hold_valid && model_hold_index == index) ? 32'(model_hold) :
            32'(model_count[index][47:32]);
      end
    end else if (offset == REG_CTRL) begin
      data = {23'd0, model_pref_enable, 7'd0, model_enable};
      if (req.write) begin
        if (req.strb[0]) begin
          model_enable = req.wdata[0];
          clear = req.wdata[1];
        end
        if (req.strb[1]) model_pref_enable = req.wdata[8];
      end
    end else if (offset == REG_PREF_THRESHOLD) begin
      data = {8'd0, model_reads_high, model_accuracy_high, model_accuracy_low};
      if (req.write) begin
        if (req.strb[0]) model_accuracy_low = req.wdata[7:0];
        if (req.strb[1]) model_accuracy_high = req.wdata[15:8];
        if (req.strb[2]) model_reads_high = req.wdata[23:16];
      end
    end else if (offset == REG_PREF_INTERVAL) begin
      data = {16'd0, model_interval};
      if (req.write) begin
        if (req.strb[0]) model_interval[7:0] = req.wdata[7:0];
        if (req.strb[1]) model_interval[15:8] = req.wdata[15:8];
      end
    end else if (offset == REG_PREF_STATUS) begin
      data = {30'd0, model_level};
      error = req.write;
    end else begin
      error = 1'b1;
    end
    if (error || req.write) data = '0;
  endfunction

  // Check last cycle's answer, then step the model on this cycle's inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [COUNTERS-1:0] bump;
      logic clear;
      logic enable_before;
      if (expect_valid) begin
        if (!perf_hub_rsp.valid) fail("no answer in the cycle after a request");
        else if (perf_hub_rsp.err != expect_error || perf_hub_rsp.rdata != expect_data) begin
          fail($sformatf("answer err %0d data %08h, expected err %0d data %08h",
                         perf_hub_rsp.err, perf_hub_rsp.rdata, expect_error, expect_data));
        end
        last_rdata = perf_hub_rsp.rdata;
        last_error = perf_hub_rsp.err;
      end else if (perf_hub_rsp.valid) begin
        fail("answer without a request");
      end
      if (perf_slice_pref_cfg.enable != model_pref_enable ||
          perf_slice_pref_cfg.interval != model_interval ||
          perf_slice_pref_cfg.accuracy_high != model_accuracy_high ||
          perf_slice_pref_cfg.accuracy_low != model_accuracy_low ||
          perf_slice_pref_cfg.reads_high != model_reads_high) begin
        fail("prefetcher settings to the slice differ from the registers");
      end

      bump = model_events();
      enable_before = model_enable;
      clear = 1'b0;
      model_load_index = -1;
      expect_valid = hub_perf_req.valid;
      if (hub_perf_req.valid) begin
        model_access(hub_perf_req, expect_error, expect_data, clear);
        if (hub_perf_req.write) writes++;
        else reads++;
      end
      for (int n = 0; n < COUNTERS; n++) begin
        if (clear) model_count[n] = '0;
        else if (model_load_index == n)
          model_count[n] = model_load_value + (enable_before ? model_amount(n, bump) : '0);
        else if (enable_before) model_count[n] = model_count[n] + model_amount(n, bump);
      end
      if (clear) begin
        model_hold_valid = 1'b0;
        model_pending_valid = 1'b0;
      end
      model_level = slice_perf_event.throttle;
    end
  end

  // Drive random events each cycle, with the events a test forces on top
  zt_event_t forced_event = '0;

  always @(negedge clk) begin
    zt_event_t value;
    value = forced_event;
    if (rst_n && event_rate > 0) begin
      value.l1d_miss |= ($urandom_range(99) < event_rate);
      value.l1i_miss |= ($urandom_range(99) < event_rate);
      value.l2_miss |= ($urandom_range(99) < event_rate);
      value.demand_walk |= ($urandom_range(99) < event_rate);
      value.prefetch_walk |= ($urandom_range(99) < event_rate);
      value.demand_read |= ($urandom_range(99) < event_rate);
      value.prefetch_read |= ($urandom_range(99) < event_rate);
      value.fence_done |= ($urandom_range(99) < event_rate);
      value.walk_killed |= ($urandom_range(99) < event_rate);
      if (atomic_events) begin
        value.atomic |= ($urandom_range(99) < event_rate);
        if (value.atomic && ($urandom_range(99) < event_rate))
          value.atomic_mismatch = MISMATCH_COUNT_W'($urandom_range(1, 2));
      end
      value.throttle = 2'($urandom_range(3));
      hub_perf_overflow = ($urandom_range(99) < event_rate);
    end else begin
      hub_perf_overflow = 1'b0;
    end
    slice_perf_event = value;
  end

  // One bank access; the answer is checked by the model
  task automatic access(input logic write, input logic [7:0] offset, input logic [31:0] wdata,
                        input logic [3:0] strb);
    @(negedge clk);
    hub_perf_req = '{valid: 1'b1, write: write, offset: offset, wdata: wdata, strb: strb};
    @(negedge clk);
    hub_perf_req = '0;
    @(negedge clk);
    if ($urandom_range(1) == 1) @(negedge clk);
  endtask

  task automatic read(input logic [7:0] offset);
    access(1'b0, offset, '0, '0);
  endtask

  task automatic write(input logic [7:0] offset, input logic [31:0] wdata,
                       input logic [3:0] strb = 4'hF);
    access(1'b1, offset, wdata, strb);
  endtask

  task automatic read_all();
    for (int n = 0; n < COUNTERS; n++) begin
      read(8'(8 * n));
      read(8'(8 * n + 4));
    end
    read(REG_CTRL);
    read(REG_PREF_THRESHOLD);
    read(REG_PREF_INTERVAL);
    read(REG_PREF_STATUS);
  endtask

  // Raise random atomic events at the rate given, reading every counter between rounds
  task automatic random_atomic_events(input int rate);
    atomic_events = 1;
    event_rate = rate;
    for (int round = 0; round < 10; round++) begin
      repeat ($urandom_range(10, 200)) @(negedge clk);
      read_all();
    end
    event_rate = 0;
    atomic_events = 0;
    repeat (4) @(negedge clk);
    read_all();
  endtask

  task automatic expect_read(input logic [7:0] offset, input logic [31:0] value);
    read(offset);
    if (last_error || last_rdata != value) begin
      fail($sformatf("read of %02h: err %0d data %08h, expected %08h", offset, last_error,
                     last_rdata, value));
    end
  endtask

  // Reset values, access types, strobes and unmapped offsets
  task automatic test_regs();
    // The level counters count every cycle from reset, so the model checks their values
    $display("regs: reset values");
    for (int n = 0; n < COUNTERS; n++) begin
      if (n >= 4 && n < 8) begin
        read(8'(8 * n));
        read(8'(8 * n + 4));
      end else begin
        expect_read(8'(8 * n), '0);
        expect_read(8'(8 * n + 4), '0);
      end
    end
    expect_read(REG_CTRL, CTRL_RESET);
    expect_read(REG_PREF_THRESHOLD, THRESHOLD_RESET);
    expect_read(REG_PREF_INTERVAL, INTERVAL_RESET);
    expect_read(REG_PREF_STATUS, '0);

    $display("regs: counter writes with every strobe pattern");
    for (int round = 0; round < 64; round++) begin
      int index;
      index = $urandom_range(COUNTERS - 1);
      if ($urandom_range(3) != 0) write(8'(8 * index + 4), $urandom, 4'($urandom_range(15)));
      if ($urandom_range(3) != 0) index = $urandom_range(COUNTERS - 1);
      write(8'(8 * index), $urandom, 4'($urandom_range(15)));
      read(8'(8 * index));
      read(8'(8 * index + 4));
    end

    $display("regs: read-only registers refuse writes");
    write(REG_PREF_STATUS, 32'hFFFF_FFFF);
    if (!last_error) fail("write of PREF_STATUS answered without error");

    $display("regs: writes with every strobe pattern");
    for (int round = 0; round < 64; round++) begin
      logic [7:0] offset;
      unique case ($urandom_range(2))
        0: offset = REG_CTRL;
        1: offset = REG_PREF_THRESHOLD;
        default: offset = REG_PREF_INTERVAL;
      endcase
      write(offset, $urandom & ((offset == REG_CTRL) ? 32'hFFFF_FFFD : 32'hFFFF_FFFF),
            4'($urandom_range(15)));
      read(offset);
    end

    $display("regs: unmapped and misaligned offsets");
    for (int offset = 0; offset < 256; offset++) begin
      logic mapped;
      mapped = (offset % 4 == 0) && (offset < 8 * COUNTERS || offset == REG_CTRL ||
                                     offset == REG_PREF_THRESHOLD || offset == REG_PREF_INTERVAL ||
                                     offset == REG_PREF_STATUS);
      if (!mapped) begin
        read(8'(offset));
        if (!last_error) fail($sformatf("read of unmapped offset %02h answered without error", offset));
        write(8'(offset), 32'hFFFF_FFFF);
        if (!last_error) fail($sformatf("write of unmapped offset %02h answered without error", offset));
      end
    end
    write(REG_CTRL, CTRL_RESET);
  endtask

  // Events with enable, clear and reads of every counter
  task automatic test_counters();
    event_rate = 30;
    for (int round = 0; round < 40; round++) begin
      repeat ($urandom_range(10, 200)) @(negedge clk);
      read_all();
      unique case ($urandom_range(5))
        0: write(REG_CTRL, 32'h0000_0100);
        1: write(REG_CTRL, 32'h0000_0101);
        2: write(REG_CTRL, 32'h0000_0103);
        3: write(REG_CTRL, 32'h0000_0102);
        default: ;
      endcase
    end
    write(REG_CTRL, CTRL_RESET);
    event_rate = 0;
    repeat (4) @(negedge clk);
    $display("counters: %0d demand walks, %0d level-0 cycles at the end", model_count[0],
             model_count[4]);
    read_all();
  endtask

  // Read counters across the 32-bit boundary while they count
  task automatic test_tear();
    logic [COUNTERS-1:0][PERF_W-1:0] preset;
    int torn_live;
    torn_live = 0;
    for (int round = 0; round < 40; round++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [47:0] value;
      int index;
      index = $urandom_range(COUNTERS - 1);
      for (int n = 0; n < COUNTERS; n++) begin
        preset[n] = {16'(round), 32'hFFFF_FFFF - 32'($urandom_range(60))};
        preload(n, preset[n]);
      end
      event_rate = 100;
      repeat ($urandom_range(0, 50)) @(negedge clk);
      read(8'(8 * index));
      low = last_rdata;
      repeat ($urandom_range(0, 80)) @(negedge clk);
      read(8'(8 * index + 4));
      high = last_rdata;
      value = {high[15:0], low};
      if (high[31:16] != 0) fail("upper half of a counter has bits above 47 set");
      if (high[15:0] != 16'(round) && high[15:0] != 16'(round + 1)) begin
        fail($sformatf("counter %0d read as %012h", index, value));
      end
      if (model_count[index][47:32] != high[15:0]) torn_live++;
      event_rate = 0;
    end
    $display("tear: %0d of 40 pairs would have torn on a live upper half", torn_live);
    if (torn_live == 0) fail("no read pair crossed the 32-bit boundary");

    // A read of an upper half with no lower read of that counter before it returns the live value
    read(8'h00);
    read(8'h0C);

    // Read one upper half twice across its carry, with no lower read of it in between
    preset_all({16'h0030, 32'hFFFF_FFF0});
    read(8'h00);
    read(8'(8 * 9 + 4));
    event_rate = 100;
    repeat (40) @(negedge clk);
    event_rate = 0;
    repeat (2) @(negedge clk);
    read(8'(8 * 9 + 4));
  endtask

  // Load one counter with its upper half first, as software does
  task automatic preload(input int index, input logic [PERF_W-1:0] value);
    write(8'(8 * index + 4), 32'(value[47:32]));
    write(8'(8 * index), value[31:0]);
  endtask

  task automatic preset_all(input logic [PERF_W-1:0] value);
    for (int n = 0; n < COUNTERS; n++) preload(n, value);
  endtask

  // Read one counter as a pair, lower half first
  task automatic read_pair(input int index, output logic [PERF_W-1:0] value);
    logic [31:0] low;
    read(8'(8 * index));
    low = last_rdata;
    read(8'(8 * index + 4));
    value = {last_rdata[15:0], low};
    if (last_rdata[31:16] != 0) fail("upper half of a counter has bits above 47 set");
  endtask

  // One write in a cycle with a demand walk event
  task automatic write_with_event(input logic [7:0] offset, input logic [31:0] wdata);
    @(posedge clk);
    #1 forced_event.demand_walk = 1'b1;
    @(negedge clk);
    hub_perf_req = '{valid: 1'b1, write: 1'b1, offset: offset, wdata: wdata, strb: 4'hF};
    @(posedge clk);
    #1 forced_event = '0;
    @(negedge clk);
    hub_perf_req = '0;
    @(negedge clk);
  endtask

  // Counter writes: a preload below a carry, a write with an event, a read pair across a carry
  task automatic test_load();
    logic [PERF_W-1:0] value;
    logic [31:0] low;

    // LEVEL0_CYCLES counts every cycle at level 0, so its lower half wraps between the writes
    $display("load: preload LEVEL0_CYCLES just below a carry across bit 32");
    write(8'(8 * 4 + 4), 32'h0000_0012);
    repeat (20) @(negedge clk);
    write(8'(8 * 4), 32'hFFFF_FFF0);
    repeat (40) @(negedge clk);
    read_pair(4, value);
    $display("load: LEVEL0_CYCLES reads %012h after the carry", value);
    if (value[47:32] != 16'h0013 || value[31:0] > 32'd100)
      fail($sformatf("LEVEL0_CYCLES preloaded to 0x0012_FFFF_FFF0 reads %012h after the carry",
                     value));

    // A lower-half write alone keeps the upper half
    preload(0, 48'h0000_0000_0000);
    write(8'h00, 32'hFFFF_FFFF);
    read_pair(0, value);
    if (value != 48'h0000_FFFF_FFFF) fail($sformatf("lower-half write alone gave %012h", value));

    $display("load: write in the cycle of an event");
    write(8'h04, 32'h0000_00AB);
    write_with_event(8'h00, 32'h0000_1234);
    read_pair(0, value);
    if (value != 48'h00AB_0000_1235)
      fail($sformatf("write of 0x00AB_0000_1234 with an event reads %012h, expected 00ab00001235",
                     value));
    write_with_event(8'h00, 32'hFFFF_FFFF);
    read_pair(0, value);
    if (value != 48'h00AC_0000_0000)
      fail($sformatf("write of 0xFFFF_FFFF with an event reads %012h, expected 00ac00000000", value));

    $display("load: read pair across a carry");
    preload(0, 48'h0007_FFFF_FFFE);
    read(8'h00);
    low = last_rdata;
    event_rate = 100;
    repeat (8) @(negedge clk);
    event_rate = 0;
    repeat (2) @(negedge clk);
    read(8'h04);
    value = {last_rdata[15:0], low};
    if (value != 48'h0007_FFFF_FFFE)
      fail($sformatf("pair read across the carry gave %012h, expected 0007fffffffe", value));
    read(8'h08);
    read(8'h04);
    if (last_rdata != 32'h0000_0008)
      fail($sformatf("upper half after the carry reads %08h, expected 00000008", last_rdata));
    read_pair(0, value);
    if (value[47:32] != 16'h0008 || value[31:0] < 32'd2)
      fail($sformatf("pair read after the carry gave %012h", value));

    // A pending upper half survives a write of another counter and dies with a clear
    write(8'h0C, 32'h0000_0055);
    write(8'h00, 32'h0000_0001);
    write(8'h08, 32'h0000_0002);
    read_pair(1, value);
    if (value != 48'h0055_0000_0002) fail($sformatf("counter 1 reads %012h, expected 005500000002", value));
    write(8'h0C, 32'h0000_0066);
    write(REG_CTRL, 32'h0000_0103);
    write(8'h08, 32'h0000_0003);
    read_pair(1, value);
    if (value != 48'h0000_0000_0003) fail($sformatf("counter 1 reads %012h after a clear, expected 3", value));
  endtask

  // Pulse the atomic events for one cycle each, a mismatch only with its atomic
  task automatic pulse_atomics(input int count, input int mismatch_every);
    for (int n = 0; n < count; n++) begin
      @(posedge clk);
      #1 forced_event.atomic = 1'b1;
      forced_event.atomic_mismatch = (mismatch_every > 0) && (n % mismatch_every == 0);
      @(posedge clk);
      #1 forced_event = '0;
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  // Raise a mismatch count for one cycle
  task automatic pulse_mismatches(input int count);
    @(posedge clk);
    #1 forced_event.atomic_mismatch = MISMATCH_COUNT_W'(count);
    @(posedge clk);
    #1 forced_event = '0;
  endtask

  task automatic expect_pair(input int index, input logic [PERF_W-1:0] expected, input string what);
    logic [PERF_W-1:0] value;
    read_pair(index, value);
    $display("atomics: %s reads %0d", what, value);
    if (value != expected) fail($sformatf("%s reads %012h, expected %012h", what, value, expected));
  endtask

  // Atomics sent and compare mismatches: counts, COUNT_ENABLE, a carry and CLEAR
  task automatic test_atomics();
    pulse_atomics(37, 8);
    repeat (4) @(negedge clk);
    expect_pair(14, 48'd37, "ATOMICS after 37 atomics");
    expect_pair(15, 48'd5, "ATOMIC_MISMATCHES after 5 mismatches");

    write(REG_CTRL, 32'h0000_0100);
    pulse_atomics(10, 1);
    repeat (4) @(negedge clk);
    expect_pair(14, 48'd37, "ATOMICS with COUNT_ENABLE 0");
    expect_pair(15, 48'd5, "ATOMIC_MISMATCHES with COUNT_ENABLE 0");
    write(REG_CTRL, CTRL_RESET);

    preload(15, 48'h0000_FFFF_FFFE);
    pulse_atomics(3, 1);
    repeat (4) @(negedge clk);
    expect_pair(15, 48'h0001_0000_0001, "ATOMIC_MISMATCHES preloaded below a carry");
    expect_pair(14, 48'd40, "ATOMICS after 3 more");

    // Random atomic events against the model, with reads of every counter
    random_atomic_events(30);

    write(REG_CTRL, 32'h0000_0103);
    expect_pair(14, 48'd0, "ATOMICS after CLEAR");
    expect_pair(15, 48'd0, "ATOMIC_MISMATCHES after CLEAR");
  endtask

  // Several compare mismatches in one cycle: each adds to counter 15, with COUNT_ENABLE, a
  // carry, a lower-half write in the same cycle and random counts
  task automatic test_mismatch_count();
    logic [PERF_W-1:0] value;

    $display("mismatch_count: 4 cycles of 2 mismatches and 3 of 1");
    for (int n = 0; n < 4; n++) pulse_mismatches(2);
    for (int n = 0; n < 3; n++) pulse_mismatches(1);
    pulse_mismatches(2);
    repeat (4) @(negedge clk);
    expect_pair(15, 48'd13, "ATOMIC_MISMATCHES after 13 mismatches in 5 cycles");
    expect_pair(14, 48'd0, "ATOMICS after mismatches alone");

    write(REG_CTRL, 32'h0000_0100);
    pulse_mismatches(2);
    repeat (4) @(negedge clk);
    expect_pair(15, 48'd13, "ATOMIC_MISMATCHES with COUNT_ENABLE 0");
    write(REG_CTRL, CTRL_RESET);

    preload(15, 48'h0000_FFFF_FFFF);
    pulse_mismatches(2);
    repeat (4) @(negedge clk);
    expect_pair(15, 48'h0001_0000_0001, "ATOMIC_MISMATCHES preloaded below a carry");

    $display("mismatch_count: a lower-half write in the cycle of 2 mismatches");
    write(8'(8 * 15 + 4), 32'h0000_0012);
    @(posedge clk);
    #1 forced_event.atomic_mismatch = MISMATCH_COUNT_W'(2);
    @(negedge clk);
    hub_perf_req = '{valid: 1'b1, write: 1'b1, offset: 8'(8 * 15), wdata: 32'h0000_0100, strb: 4'hF};
    @(posedge clk);
    #1 forced_event = '0;
    @(negedge clk);
    hub_perf_req = '0;
    repeat (4) @(negedge clk);
    read_pair(15, value);
    $display("mismatch_count: counter 15 reads %012h", value);
    if (value != 48'h0012_0000_0102)
      fail($sformatf("write of 0x0012_0000_0100 with 2 mismatches reads %012h, expected 001200000102",
                     value));

    $display("mismatch_count: random counts of 1 and 2 against the model");
    random_atomic_events(40);
  endtask

  // Reset in mid-traffic, with an access in the first cycle after reset
  task automatic test_reset();
    event_rate = 40;
    for (int round = 0; round < 6; round++) begin
      repeat ($urandom_range(20, 300)) @(negedge clk);
      write(REG_PREF_INTERVAL, 32'($urandom));
      @(negedge clk);
      hub_perf_req = '{valid: 1'b1, write: 1'b0, offset: 8'h00, wdata: '0, strb: '0};
      #1 rst_n = 1'b0;
      $display("reset %0d at cycle %0d", round, cycle);
      @(negedge clk);
      hub_perf_req = '0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      hub_perf_req = '{valid: 1'b1, write: 1'b0, offset: REG_PREF_INTERVAL, wdata: '0, strb: '0};
      @(negedge clk);
      hub_perf_req = '0;
      read_all();
    end
    event_rate = 0;

    // Read an upper half first after a reset
    @(negedge clk);
    #1 rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    preset_all({16'h0005, 32'h0000_0000});
    read(8'h04);

    // Clear between the two halves of a read pair
    read(8'h00);
    write(REG_CTRL, 32'h0000_0103);
    read(8'h04);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    event_rate = 0;
    atomic_events = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "regs") test_regs();
    else if (test_name == "counters") test_counters();
    else if (test_name == "tear") test_tear();
    else if (test_name == "reset") test_reset();
    else if (test_name == "load") test_load();
    else if (test_name == "atomics") test_atomics();
    else if (test_name == "mismatch_count") test_mismatch_count();
    else $fatal(1, "unknown test %s", test_name);

    repeat (4) @(negedge clk);
    $display("tb_perf: %0d reads, %0d writes, %0d cycles", reads, writes, cycle);
    if (errors == 0) $display("PASS tb_perf %s", test_name);
    else $fatal(1, "FAIL tb_perf %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
