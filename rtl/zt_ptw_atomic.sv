// Walker atomic issue and tracking

module zt_ptw_atomic
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic clk,
    input logic rst_n,

    // contexts; the state and the update fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_ctx_t [WALK_CTX-1:0] ctx_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [WALK_CTX-1:0] ctx_cancel,
    input logic      [WALK_CTX-1:0] ctx_kill,

    // write check of a waiting atomic, taken only in a cycle without a step
    input  logic             step_valid,
    output logic             write_check_valid,
    output logic [CTX_W-1:0] write_check_index,
    output logic [ PA_W-1:0] write_check_addr,

    // atomic grant
    output logic             aw_load,
    output logic [CTX_W-1:0] aw_index,
    output logic             aw_handshake,

    // R beats and B responses; the registered beat is shared with the PTE decode
    input  logic                mem_ptw_rvalid,
    input  logic [AXI_ID_W-1:0] arrive_id,
    output logic                arrive_atomic,
    // Only the ID, the data and the error bit of the registered beat are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  zt_axi_r_t           beat_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                mem_ptw_bvalid,
    input  zt_axi_b_t           mem_ptw_b,

    // atomics with both R and B in, and their compare mismatches of this cycle
    output logic [        WALK_CTX-1:0] atomic_done,
    output logic [        WALK_CTX-1:0] atomic_matched,
    output logic [        WALK_CTX-1:0] atomic_error,
    output logic [MISMATCH_COUNT_W-1:0] mismatch_count,

    // AXI5 AW and W channels
    output logic       ptw_mem_awvalid,
    input  logic       mem_ptw_awready,
    output zt_axi_aw_t ptw_mem_aw,
    output logic       ptw_mem_wvalid,
    input  logic       mem_ptw_wready,
    output zt_axi_w_t  ptw_mem_w
);

  localparam logic [2:0] AXI_SIZE_8B = 3'd3;
  localparam logic [2:0] AXI_PROT_PRIV_DATA = 3'b001;
  localparam int unsigned TALLY_W = $clog2(WALK_CTX + 1);

  logic       [WALK_CTX-1:0] ctx_atomic;
  logic       [WALK_CTX-1:0] write_request;
  logic       [WALK_CTX-1:0] aw_request;
  logic       [    PA_W-1:0] aw_addr;
  logic                      awvalid_q;
  zt_axi_aw_t                aw_q;
  logic                      wvalid_q;
  logic                      w_second_q;
  logic       [   PTE_W-1:0] w_compare_q;
  logic       [   PTE_W-1:0] w_swap_q;
  logic                      w_handshake;

  logic                      beat_atomic_q;
  logic       [   CTX_W-1:0] beat_index;
  logic                      beat_matches;
  logic                      b_valid_q;
  zt_axi_b_t                 b_q;
  logic       [WALK_CTX-1:0] r_seen_q;
  logic       [WALK_CTX-1:0] b_seen_q;
  logic       [WALK_CTX-1:0] matched_q;
  logic       [WALK_CTX-1:0] error_q;
  logic       [WALK_CTX-1:0] mismatch;
  logic       [ TALLY_W-1:0] mismatch_tally;

  // Find the atomics waiting for their write check and for AW. A context killed now waits for
  // its mark.
  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      ctx_atomic[i] = (ctx_q[i].state == CTX_ATOMIC);
      write_request[i] = (ctx_q[i].state == CTX_WRITE_PMP) && !ctx_cancel[i] && !ctx_kill[i];
      aw_request[i] = (ctx_q[i].state == CTX_AWQ) && !ctx_cancel[i] && !ctx_kill[i];
    end
  end

  // Check the lowest waiting atomic's address in a cycle without a step
  always_comb begin
    write_check_index = '0;
    for (int i = WALK_CTX - 1; i >= 0; i--) begin
      if (write_request[i]) write_check_index = CTX_W'(i);
    end
  end

  assign write_check_valid = (|write_request) && !step_valid;
  assign write_check_addr = atomic_address(ctx_q[write_check_index]);

  // Send one atomic at a time: AW and both W beats leave on their own handshakes, and the
  // next atomic loads once all three are out
  always_comb begin
    aw_index = '0;
    for (int i = WALK_CTX - 1; i >= 0; i--) begin
      if (aw_request[i]) aw_index = CTX_W'(i);
    end
  end

  assign aw_addr = atomic_address(ctx_q[aw_index]);
  assign aw_load = (|aw_request) && !awvalid_q && !wvalid_q;
  assign aw_handshake = awvalid_q && mem_ptw_awready;
  assign w_handshake = wvalid_q && mem_ptw_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q  <= 1'b0;
      wvalid_q   <= 1'b0;
      w_second_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q  <= 1'b1;
      wvalid_q   <= 1'b1;
      w_second_q <= 1'b0;
    end else begin
      if (aw_handshake) awvalid_q <= 1'b0;
      if (w_handshake) begin
        w_second_q <= 1'b1;
        if (w_second_q) wvalid_q <= 1'b0;
      end
    end
  end

  // WRAP keeps both beats in the 16-byte block of the PTE when it sits in the upper half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q <= '0;
      w_compare_q <= '0;
      w_swap_q <= '0;
    end else if (aw_load) begin
      aw_q.id <= AXI_ID_W'(aw_index);
      aw_q.addr <= aw_addr;
      aw_q.len <= 8'd1;
      aw_q.size <= AXI_SIZE_8B;
      aw_q.burst <= aw_addr[3] ? AXI_BURST_WRAP : AXI_BURST_INCR;
      aw_q.prot <= AXI_PROT_PRIV_DATA;
      aw_q.atop <= AXI_ATOP_COMPARE;
      w_compare_q <= atomic_compare(ctx_q[aw_index]);
      w_swap_q <= atomic_swap(ctx_q[aw_index]);
    end
  end

  assign ptw_mem_awvalid = awvalid_q;
  assign ptw_mem_aw = aw_q;
  assign ptw_mem_wvalid = wvalid_q;
  assign ptw_mem_w.data = w_second_q ? w_swap_q : w_compare_q;
  assign ptw_mem_w.strb = '1;
  assign ptw_mem_w.last = w_second_q;

  // Register whether the arriving R beat is an atomic's old value. The beat itself is
  // registered beside the PTE decode, and here it is only compared.
  assign arrive_atomic = ctx_atomic[CTX_W'(arrive_id)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_atomic_q <= 1'b0;
    end else begin
      beat_atomic_q <= mem_ptw_rvalid && arrive_atomic;
    end
  end

  assign beat_index = CTX_W'(beat_r.id);
  assign beat_matches = (beat_r.data == atomic_compare(ctx_q[beat_index]));

  // Register B of an atomic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid_q <= 1'b0;
    else b_valid_q <= mem_ptw_bvalid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_q <= '0;
    else if (mem_ptw_bvalid) b_q <= mem_ptw_b;
  end

  // Track R and B of each context's atomic from its grant. A killed walk lets its atomic
  // finish before it restarts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_seen_q <= '0;
      b_seen_q <= '0;
      matched_q <= '0;
      error_q <= '0;
    end else begin
      for (int i = 0; i < WALK_CTX; i++) begin
        if (aw_load && (aw_index == CTX_W'(i))) begin
          r_seen_q[i] <= 1'b0;
          b_seen_q[i] <= 1'b0;
          matched_q[i] <= 1'b0;
          error_q[i] <= 1'b0;
        end else if (ctx_atomic[i]) begin
          if (beat_atomic_q && (beat_index == CTX_W'(i))) begin
            r_seen_q[i]  <= 1'b1;
            matched_q[i] <= beat_matches;
          end
          if (b_valid_q && (CTX_W'(b_q.id) == CTX_W'(i))) b_seen_q[i] <= 1'b1;
          error_q[i] <= error_q[i] ||
              (beat_atomic_q && (beat_index == CTX_W'(i)) && beat_r.resp[1]) ||
              (b_valid_q && (CTX_W'(b_q.id) == CTX_W'(i)) && b_q.resp[1]);
        end
      end
    end
  end

  // Count the mismatches of the atomics that end now. One R beat and one B response arrive
  // in a cycle, so at most two atomics end together.
  always_comb begin
    mismatch_tally = '0;
    for (int i = 0; i < WALK_CTX; i++) begin
      atomic_done[i] = ctx_atomic[i] && r_seen_q[i] && b_seen_q[i];
      mismatch[i] = atomic_done[i] && !error_q[i] && !matched_q[i];
      mismatch_tally = mismatch_tally + TALLY_W'(mismatch[i]);
    end
  end

  assign atomic_matched = matched_q;
  assign atomic_error = error_q;
  assign mismatch_count = MISMATCH_COUNT_W'(mismatch_tally);

endmodule
