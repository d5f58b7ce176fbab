// Formal miter of the walker's atomic unit and a faulty copy

module zt_ptw_atomic_fault_formal
  import zt_pkg::*;
  import zt_ptw_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input walk_ctx_t     [WALK_CTX-1:0] ctx_q,
    input logic          [WALK_CTX-1:0] ctx_cancel,
    input logic          [WALK_CTX-1:0] ctx_kill,
    input logic                         step_valid,
    input logic                         mem_ptw_rvalid,
    input logic          [AXI_ID_W-1:0] arrive_id,
    input zt_axi_r_t                    beat_r,
    input logic                         mem_ptw_bvalid,
    input zt_axi_b_t                    mem_ptw_b,
    input logic                         mem_ptw_awready,
    input logic                         mem_ptw_wready
);

  typedef struct packed {
    logic                        write_check_valid;
    logic [CTX_W-1:0]            write_check_index;
    logic [PA_W-1:0]             write_check_addr;
    logic                        aw_load;
    logic [CTX_W-1:0]            aw_index;
    logic                        aw_handshake;
    logic                        arrive_atomic;
    logic [WALK_CTX-1:0]         atomic_done;
    logic [WALK_CTX-1:0]         atomic_matched;
    logic [WALK_CTX-1:0]         atomic_error;
    logic [MISMATCH_COUNT_W-1:0] mismatch_count;
    logic                        ptw_mem_awvalid;
    zt_axi_aw_t                  ptw_mem_aw;
    logic                        ptw_mem_wvalid;
    zt_axi_w_t                   ptw_mem_w;
  } atomic_outputs_t;

  atomic_outputs_t ref_out;
  atomic_outputs_t fault_out;
  atomic_outputs_t ref_seen;
  atomic_outputs_t fault_seen;
  logic            same_state;
  logic            same_flags;
  logic            atomic_waiting;
  logic            started_q = 1'b0;
  logic            settled_q = 1'b0;

  zt_ptw_atomic #(
      .WALK_CTX(WALK_CTX)
  ) u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_q            (ctx_q),
      .ctx_cancel       (ctx_cancel),
      .ctx_kill         (ctx_kill),
      .step_valid       (step_valid),
      .write_check_valid(ref_out.write_check_valid),
      .write_check_index(ref_out.write_check_index),
      .write_check_addr (ref_out.write_check_addr),
      .aw_load          (ref_out.aw_load),
      .aw_index         (ref_out.aw_index),
      .aw_handshake     (ref_out.aw_handshake),
      .mem_ptw_rvalid   (mem_ptw_rvalid),
      .arrive_id        (arrive_id),
      .arrive_atomic    (ref_out.arrive_atomic),
      .beat_r           (beat_r),
      .mem_ptw_bvalid   (mem_ptw_bvalid),
      .mem_ptw_b        (mem_ptw_b),
      .atomic_done      (ref_out.atomic_done),
      .atomic_matched   (ref_out.atomic_matched),
      .atomic_error     (ref_out.atomic_error),
      .mismatch_count   (ref_out.mismatch_count),
      .ptw_mem_awvalid  (ref_out.ptw_mem_awvalid),
      .mem_ptw_awready  (mem_ptw_awready),
      .ptw_mem_aw       (ref_out.ptw_mem_aw),
      .ptw_mem_wvalid   (ref_out.ptw_mem_wvalid),
      .mem_ptw_wready   (mem_ptw_wready),
      .ptw_mem_w        (ref_out.ptw_mem_w)
  );

  zt_ptw_atomic_fault #(
      .WALK_CTX(WALK_CTX)
  ) u_fault (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_q            (ctx_q),
      .ctx_cancel       (ctx_cancel),
      .ctx_kill         (ctx_kill),
      .step_valid       (step_valid),
      .write_check_valid(fault_out.write_check_valid),
      .write_check_index(fault_out.write_check_index),
      .write_check_addr (fault_out.write_check_addr),
      .aw_load          (fault_out.aw_load),
      .aw_index         (fault_out.aw_index),
      .aw_handshake     (fault_out.aw_handshake),
      .mem_ptw_rvalid   (mem_ptw_rvalid),
      .arrive_id        (arrive_id),
      .arrive_atomic    (fault_out.arrive_atomic),
      .beat_r           (beat_r),
      .mem_ptw_bvalid   (mem_ptw_bvalid),
      .mem_ptw_b        (mem_ptw_b),
      .atomic_done      (fault_out.atomic_done),
      .atomic_matched   (fault_out.atomic_matched),
      .atomic_error     (fault_out.atomic_error),
      .mismatch_count   (fault_out.mismatch_count),
      .ptw_mem_awvalid  (fault_out.ptw_mem_awvalid),
      .mem_ptw_awready  (mem_ptw_awready),
      .ptw_mem_aw       (fault_out.ptw_mem_aw),
      .ptw_mem_wvalid   (fault_out.ptw_mem_wvalid),
      .mem_ptw_wready   (mem_ptw_wready),
      .ptw_mem_w        (fault_out.ptw_mem_w)
  );

  // Count the reset cycle and the first cycle after it
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    settled_q <= started_q;
  end

  // Compare every register but the beat flag, and the second-beat flag only while a W beat is
  // valid, since every atomic's load clears it before its first beat
  assign same_state =
      (u_fault.awvalid_q == u_ref.awvalid_q) &&
      (u_fault.aw_q == u_ref.aw_q) &&
      (u_fault.wvalid_q == u_ref.wvalid_q) &&
      (!u_ref.wvalid_q || (u_fault.w_second_q == u_ref.w_second_q)) &&
      (u_fault.w_compare_q == u_ref.w_compare_q) &&
      (u_fault.w_swap_q == u_ref.w_swap_q) &&
      (u_fault.b_valid_q == u_ref.b_valid_q) &&
      (u_fault.b_q == u_ref.b_q) &&
      (u_fault.r_seen_q == u_ref.r_seen_q) &&
      (u_fault.b_seen_q == u_ref.b_seen_q) &&
      (u_fault.matched_q == u_ref.matched_q) &&
      (u_fault.error_q == u_ref.error_q);

  always_comb begin
    atomic_waiting = 1'b0;
    for (int i = 0; i < WALK_CTX; i++) atomic_waiting |= (ctx_q[i].state == CTX_ATOMIC);
  end

  // Reset in the first cycle only. The walker resets every context to CTX_IDLE (its ctx_q is
  // cleared), so no context is in the atomic state in the first cycle after reset.
  always_comb begin
    assume (rst_n == started_q);
    if (started_q && !settled_q) assume (!atomic_waiting);
  end

  // Blank the W payload while no beat is valid, because the memory ignores it then
  always_comb begin
    ref_seen = ref_out;
    fault_seen = fault_out;
    if (!ref_out.ptw_mem_wvalid) ref_seen.ptw_mem_w = '0;
    if (!fault_out.ptw_mem_wvalid) fault_seen.ptw_mem_w = '0;
  end

  // Give the same outputs from both copies. Every other input is free.
  always_comb begin
    if (started_q && rst_n) assert (fault_seen == ref_seen);
  end

  // Hold equal state, and the same beat flag from the second cycle after reset. These make the
  // proof inductive.
  always_comb begin
    if (started_q && rst_n) begin
      assert (same_state);
      if (settled_q) assert (u_fault.beat_atomic_q == u_ref.beat_atomic_q);
    end
  end

  assign same_flags = (u_fault.beat_atomic_q == u_ref.beat_atomic_q) &&
      (u_fault.w_second_q == u_ref.w_second_q);

  // Reach a cycle that a flag differs in, so the miter is not vacuous
  always_comb begin
    if (started_q && rst_n) cover (!same_flags);
  end

endmodule
