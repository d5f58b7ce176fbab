// AXI guard protocol checker

module zt_axi_guard_checker
  import zt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       slice_clamp,
    input logic       ptw_guard_arvalid,
    input logic       guard_ptw_arready,
    input zt_axi_ar_t ptw_guard_ar,
    input logic       guard_ptw_rvalid,
    input logic       ptw_guard_rready,
    input logic       guard_mem_arvalid,
    input logic       mem_guard_arready,
    input zt_axi_ar_t guard_mem_ar,
    input logic       mem_guard_rvalid,
    input logic       guard_mem_rready,
    input zt_axi_r_t  mem_guard_r,
    input logic       guard_discard
);

  localparam int unsigned IDS = 2 ** AXI_ID_W;

  // Random start values mean nothing until a reset has been seen, because a reset held from
  // time zero gives no falling edge. The checker alone uses an initial value for this.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  logic [IDS-1:0] mem_open_q;
  logic [IDS-1:0] slice_open_q;
  logic [IDS-1:0] before_clamp_q;
  logic mem_handshake;
  logic slice_handshake;
  logic beat_dropped;

  assign mem_handshake = guard_mem_arvalid && mem_guard_arready;
  assign slice_handshake = ptw_guard_arvalid && guard_ptw_arready;
  assign beat_dropped = mem_guard_rvalid && (slice_clamp || before_clamp_q[mem_guard_r.id]);

  // Follow each ID from the slice's AR to its beat, and whether a clamp came between
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_open_q <= '0;
      slice_open_q <= '0;
      before_clamp_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (mem_handshake && guard_mem_ar.id == AXI_ID_W'(id)) mem_open_q[id] <= 1'b1;
        if (slice_handshake && ptw_guard_ar.id == AXI_ID_W'(id)) slice_open_q[id] <= 1'b1;
        if (slice_clamp && slice_open_q[id]) before_clamp_q[id] <= 1'b1;
        if (mem_guard_rvalid && mem_guard_r.id == AXI_ID_W'(id)) begin
          mem_open_q[id] <= 1'b0;
          slice_open_q[id] <= 1'b0;
          before_clamp_q[id] <= 1'b0;
        end
      end
    end
  end

  // Memory side
  a_mem_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      guard_mem_arvalid && !mem_guard_arready |=> guard_mem_arvalid && $stable(
      guard_mem_ar
  ));

  a_mem_one_read_per_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_handshake |-> !mem_open_q[guard_mem_ar.id]);

  a_mem_beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_guard_rvalid |-> mem_open_q[mem_guard_r.id]);

  a_mem_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) guard_mem_rready);

  // Slice side
  a_no_accept_clamped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) guard_ptw_arready |-> !slice_clamp);

  a_no_reuse_open_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slice_handshake |-> !slice_open_q[ptw_guard_ar.id]);

  a_slice_takes_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      guard_ptw_rvalid && !slice_clamp |-> ptw_guard_rready);

  a_old_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_dropped |=> !guard_ptw_rvalid);

  a_kept_beat_passed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && $past(
      mem_guard_rvalid && !beat_dropped
  ) && !slice_clamp |-> guard_ptw_rvalid);

  a_nothing_while_clamped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) guard_ptw_rvalid |-> !slice_clamp);

  a_discard_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_dropped || ($past(
      rst_n
  ) && $past(
      mem_guard_rvalid && !beat_dropped
  ) && slice_clamp) |=> guard_discard);

endmodule

bind zt_axi_guard zt_axi_guard_checker u_axi_guard_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .slice_clamp      (slice_clamp),
    .ptw_guard_arvalid(ptw_guard_arvalid),
    .guard_ptw_arready(guard_ptw_arready),
    .ptw_guard_ar     (ptw_guard_ar),
    .guard_ptw_rvalid (guard_ptw_rvalid),
    .ptw_guard_rready (ptw_guard_rready),
    .guard_mem_arvalid(guard_mem_arvalid),
    .mem_guard_arready(mem_guard_arready),
    .guard_mem_ar     (guard_mem_ar),
    .mem_guard_rvalid (mem_guard_rvalid),
    .guard_mem_rready (guard_mem_rready),
    .mem_guard_r      (mem_guard_r),
    .guard_discard    (guard_discard)
);
