// Per-core counter bank

module zt_perf
  import zt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  zt_event_t    slice_perf_event,
    input  logic         hub_perf_overflow,
    input  zt_bank_req_t hub_perf_req,
    output zt_bank_rsp_t perf_hub_rsp,
    output zt_pref_cfg_t perf_slice_pref_cfg
);

  localparam int unsigned COUNTERS = 16;
  localparam int unsigned INDEX_W = $clog2(COUNTERS);
  localparam int unsigned HIGH_W = PERF_W - APB_DATA_W;
  localparam int unsigned EVENTS_W = MISMATCH_COUNT_W + 1;

  // Counter numbers; counter n is read at offsets 8n (bits 31:0) and 8n + 4 (bits 47:32)
  localparam int unsigned CNT_DEMAND_WALKS = 0;
  localparam int unsigned CNT_PREFETCH_WALKS = 1;
  localparam int unsigned CNT_DEMAND_READS = 2;
  localparam int unsigned CNT_PREFETCH_READS = 3;
  localparam int unsigned CNT_LEVEL0_CYCLES = 4;
  localparam int unsigned CNT_SQ_OVERFLOWS = 8;
  localparam int unsigned CNT_DTLB_MISSES = 9;
  localparam int unsigned CNT_ITLB_MISSES = 10;
  localparam int unsigned CNT_L2_MISSES = 11;
  localparam int unsigned CNT_FENCES = 12;
  localparam int unsigned CNT_WALKS_KILLED = 13;
  localparam int unsigned CNT_ATOMICS = 14;
  localparam int unsigned CNT_ATOMIC_MISMATCHES = 15;

  // Control register offsets
  localparam logic [7:0] REG_CTRL = 8'h80;
  localparam logic [7:0] REG_PREF_THRESHOLD = 8'h84;
  localparam logic [7:0] REG_PREF_INTERVAL = 8'h88;
  localparam logic [7:0] REG_PREF_STATUS = 8'h8C;
  localparam logic [7:0] COUNTERS_END = 8'(COUNTERS * 8);

  // Reset values of the prefetcher settings
  localparam logic [15:0] INTERVAL_RESET = 16'd1024;
  localparam logic [7:0] ACCURACY_HIGH_RESET = 8'd192;
  localparam logic [7:0] ACCURACY_LOW_RESET = 8'd64;
  localparam logic [7:0] READS_HIGH_RESET = 8'd7;

  logic [COUNTERS-1:0][PERF_W-1:0] count_q;
  logic [COUNTERS-1:0][PERF_W-1:0] count_d;
  logic [COUNTERS-1:0] count_en;
  logic [COUNTERS-1:0] bump;
  logic [MISMATCH_COUNT_W-1:0] mismatches;
  logic [COUNTERS-1:0] load;
  logic [PERF_W-1:0] load_value;
  logic [COUNTERS-1:0] load_q;
  logic [PERF_W-1:0] load_value_q;
  logic [MISMATCH_COUNT_W-1:0] load_bump_q;
  logic count_enable_q;
  zt_pref_cfg_t cfg_q;
  logic [1:0] level_q;
  logic [HIGH_W-1:0] high_hold_q;
  logic [INDEX_W-1:0] high_index_q;
  logic high_valid_q;
  logic [HIGH_W-1:0] pending_high_q;
  logic [INDEX_W-1:0] pending_index_q;
  logic pending_valid_q;

  logic access;
  logic write;
  logic [7:0] offset;
  logic [3:0] strb;
  logic [APB_DATA_W-1:0] wdata;
  logic is_counter;
  logic [INDEX_W-1:0] counter_index;
  logic counter_high;
  logic [PERF_W-1:0] counter_value;
  logic [APB_DATA_W-1:0] read_data;
  logic read_error;
  logic write_error;
  logic capture_high;
  logic write_low;
  logic write_high;
  logic pending_hit;
  logic [HIGH_W-1:0] high_base;
  logic [HIGH_W-1:0] high_merged;
  logic [APB_DATA_W-1:0] low_merged;
  logic clear;
  logic count_enable_d;
  zt_pref_cfg_t cfg_d;

  assign access = hub_perf_req.valid;
  assign write  = hub_perf_req.write;
  assign offset = hub_perf_req.offset;
  assign strb   = hub_perf_req.strb;
  assign wdata  = hub_perf_req.wdata;

  // Map events to counters
  always_comb begin
    bump = '0;
    bump[CNT_DEMAND_WALKS] = slice_perf_event.demand_walk;
    bump[CNT_PREFETCH_WALKS] = slice_perf_event.prefetch_walk;
    bump[CNT_DEMAND_READS] = slice_perf_event.demand_read;
    bump[CNT_PREFETCH_READS] = slice_perf_event.prefetch_read;
    bump[CNT_LEVEL0_CYCLES+32'(slice_perf_event.throttle)] = 1'b1;
    bump[CNT_SQ_OVERFLOWS] = hub_perf_overflow;
    bump[CNT_DTLB_MISSES] = slice_perf_event.l1d_miss;
    bump[CNT_ITLB_MISSES] = slice_perf_event.l1i_miss;
    bump[CNT_L2_MISSES] = slice_perf_event.l2_miss;
    bump[CNT_FENCES] = slice_perf_event.fence_done;
    bump[CNT_WALKS_KILLED] = slice_perf_event.walk_killed;
    bump[CNT_ATOMICS] = slice_perf_event.atomic;
    bump[CNT_ATOMIC_MISMATCHES] = |slice_perf_event.atomic_mismatch;
  end

  // The walker can end several compare mismatches in one cycle, so that counter adds a count
  assign mismatches = count_enable_q ? slice_perf_event.atomic_mismatch : '0;

  // Decode the offset
  always_comb begin
    is_counter = (offset < COUNTERS_END) && (offset[1:0] == 2'b00);
    counter_index = offset[INDEX_W+2:3];
    counter_high = offset[2];
    counter_value = '0;
    for (int n = 0; n < COUNTERS; n++) begin
      if (32'(counter_index) == n) counter_value = count_q[n];
    end

    read_data   = '0;
    read_error  = 1'b0;
    write_error = 1'b0;
    if (is_counter) begin
      if (!counter_high) read_data = counter_value[APB_DATA_W-1:0];
      else if (high_valid_q && high_index_q == counter_index) read_data = APB_DATA_W'(high_hold_q);
      else read_data = APB_DATA_W'(counter_value[PERF_W-1:APB_DATA_W]);
    end else begin
      unique case (offset)
        REG_CTRL: begin
          read_data[0] = count_enable_q;
          read_data[8] = cfg_q.enable;
        end
        REG_PREF_THRESHOLD: begin
          read_data = {8'd0, cfg_q.reads_high, cfg_q.accuracy_high, cfg_q.accuracy_low};
        end
        REG_PREF_INTERVAL: read_data = {16'd0, cfg_q.interval};
        REG_PREF_STATUS: begin
          read_data   = {30'd0, level_q};
          write_error = 1'b1;
        end
        default: begin
          read_error  = 1'b1;
          write_error = 1'b1;
        end
      endcase
    end
  end

  // Apply writes byte by byte
  always_comb begin
    count_enable_d = count_enable_q;
    cfg_d = cfg_q;
    clear = 1'b0;
    if (access && write && !write_error) begin
      unique case (offset)
        REG_CTRL: begin
          if (strb[0]) begin
            count_enable_d = wdata[0];
            clear = wdata[1];
          end
          if (strb[1]) cfg_d.enable = wdata[8];
        end
        REG_PREF_THRESHOLD: begin
          if (strb[0]) cfg_d.accuracy_low = wdata[7:0];
          if (strb[1]) cfg_d.accuracy_high = wdata[15:8];
          if (strb[2]) cfg_d.reads_high = wdata[23:16];
        end
        REG_PREF_INTERVAL: begin
          if (strb[0]) cfg_d.interval[7:0] = wdata[7:0];
          if (strb[1]) cfg_d.interval[15:8] = wdata[15:8];
        end
        default: ;
      endcase
    end
  end

  // Hold the upper half of a counter whose lower half is read, so the pair never tears
  assign capture_high = access && !write && is_counter && !counter_high;

  // Merge counter writes byte by byte
  // An upper-half write only fills the pending register. The lower-half write of the same
  // counter then loads all 48 bits at once, so a carry between the two writes is not lost.
  assign write_low = access && write && is_counter && !counter_high;
  assign write_high = access && write && is_counter && counter_high;
  assign pending_hit = pending_valid_q && (pending_index_q == counter_index);
  assign high_base = pending_hit ? pending_high_q : counter_value[PERF_W-1:APB_DATA_W];

  always_comb begin
    for (int b = 0; b < HIGH_W / 8; b++) begin
      high_merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : high_base[8*b+:8];
    end
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      low_merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : counter_value[8*b+:8];
    end
    load_value = {high_base, low_merged};
    load = '0;
    for (int n = 0; n < COUNTERS; n++) begin
      if (32'(counter_index) == n) load[n] = write_low;
    end
  end

  // Stage a counter load for the next cycle
  // The merged value comes straight from the APB write, and adding the event to it in the same
  // cycle missed the clock. The staged load adds the events of both cycles. No bank access can
  // fall in the cycle between, because a bank answers a cycle after its request and the APB
  // transfer completes a cycle later still.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= '0;
    end else begin
      load_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (|load) begin
      load_value_q <= load_value;
      if (load[CNT_ATOMIC_MISMATCHES]) load_bump_q <= mismatches;
      else load_bump_q <= MISMATCH_COUNT_W'(count_enable_q && (|(load & bump)));
    end
  end

  // Count, with a clear taking priority over the events of its cycle and a load counting them
  always_comb begin
    for (int n = 0; n < COUNTERS; n++) begin
      logic [EVENTS_W-1:0] now;
      logic [EVENTS_W-1:0] events;
      if (n == CNT_ATOMIC_MISMATCHES) now = EVENTS_W'(mismatches);
      else now = EVENTS_W'(count_enable_q && bump[n]);
      events = EVENTS_W'(load_bump_q) + now;
      count_en[n] = clear || load_q[n] || (count_enable_q && bump[n]);
      if (clear) count_d[n] = '0;
      else if (load_q[n]) count_d[n] = load_value_q + PERF_W'(events);
      else count_d[n] = count_q[n] + PERF_W'(now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int n = 0; n < COUNTERS; n++) begin
        if (count_en[n]) count_q[n] <= count_d[n];
      end
    end
  end

  // Pending upper half of a counter write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_high_q  <= '0;
      pending_index_q <= '0;
      pending_valid_q <= 1'b0;
    end else begin
      if (write_high) begin
        pending_high_q  <= high_merged;
        pending_index_q <= counter_index;
        pending_valid_q <= 1'b1;
      end else if (clear || (write_low && pending_hit)) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  // Control registers and answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_enable_q <= 1'b1;
      cfg_q.enable <= 1'b1;
      cfg_q.interval <= INTERVAL_RESET;
      cfg_q.accuracy_high <= ACCURACY_HIGH_RESET;
      cfg_q.accuracy_low <= ACCURACY_LOW_RESET;
      cfg_q.reads_high <= READS_HIGH_RESET;
      level_q <= '0;
      high_hold_q <= '0;
      high_index_q <= '0;
      high_valid_q <= 1'b0;
      perf_hub_rsp <= '0;
    end else begin
      count_enable_q <= count_enable_d;
      cfg_q <= cfg_d;
      level_q <= slice_perf_event.throttle;
      if (capture_high) begin
        high_hold_q  <= counter_value[PERF_W-1:APB_DATA_W];
        high_index_q <= counter_index;
        high_valid_q <= 1'b1;
      end else if (clear || write_low) begin
        high_valid_q <= 1'b0;
      end
      perf_hub_rsp.valid <= access;
      perf_hub_rsp.err   <= access && (write ? write_error : read_error);
      perf_hub_rsp.rdata <= (access && !write && !read_error) ? read_data : '0;
    end
  end

  assign perf_slice_pref_cfg = cfg_q;

endmodule
