// Reference sleep queue for checkers

module zt_hub_replay_track
  import zt_pkg::*;
#(
    parameter  int unsigned SQ_DEPTH   = SQ_DEPTH_DEFAULT,
    parameter  int unsigned ENTRY_W    = $bits(zt_fence_t),
    parameter  int unsigned OPEN_W     = 8,
    localparam int unsigned SQ_COUNT_W = $clog2(SQ_DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             service_start,
    input  logic [ENTRY_W-1:0]               service_entry,
    input  zt_core_state_e                   pwr_hub_state,
    input  logic                             pwr_hub_reset,
    input  logic                             replay,
    input  logic                             delivery,
    input  logic [ENTRY_W-1:0]               delivery_entry,
    input  logic                             slice_hub_ack,
    output logic [ENTRY_W-1:0]               head_q,
    output logic [SQ_COUNT_W-1:0]            count_q,
    output logic                             marker_q,
    output logic [SQ_DEPTH-1:0][ENTRY_W-1:0] queue_d,
    output logic [SQ_COUNT_W-1:0]            count_d,
    output logic                             marker_d,
    output logic [OPEN_W-1:0]                open_d,
    output logic                             delivery_open,
    output logic [ENTRY_W-1:0]               delivery_open_entry,
    output logic                             leave_replay,
    output logic                             overflow
);

  logic [SQ_DEPTH-1:0][ENTRY_W-1:0] queue_q;
  logic [OPEN_W-1:0] open_q;
  logic delivery_open_q;
  logic [ENTRY_W-1:0] delivery_entry_q;
  zt_core_state_e state_prev_q;
  logic queueable;
  logic ack_replay;
  logic requeue;
  logic collapse;
  logic append;
  logic [ENTRY_W-1:0] append_entry;

  // events of the previous cycle, applied together with the replay they caused
  logic event_append_q;
  logic [ENTRY_W-1:0] event_entry_q;
  logic event_reset_q;
  logic event_ack_q;
  logic event_delivery_q;
  logic [ENTRY_W-1:0] event_delivery_entry_q;
  logic event_off_q;

  assign head_q = queue_q[0];
  assign delivery_open = delivery || delivery_open_q;
  assign delivery_open_entry = delivery ? delivery_entry : delivery_entry_q;
  assign leave_replay = (state_prev_q == CS_REPLAY) && (pwr_hub_state == CS_AWAKE);

  // Classify the core at the start of service
  assign queueable = (pwr_hub_state == CS_REPLAY) || (pwr_hub_state == CS_ASLEEP_RET) ||
      (((pwr_hub_state == CS_AWAKE) || (pwr_hub_state == CS_DRAINING)) && pwr_hub_reset);

  // Credit an acknowledgment to an open delivery first
  assign ack_replay = event_ack_q && !event_delivery_q && (open_q != '0);
  assign requeue = event_reset_q && event_delivery_q && !event_ack_q;

  always_comb begin
    queue_d = queue_q;
    count_d = count_q;
    marker_d = marker_q;
    open_d = open_q - OPEN_W'(ack_replay);
    append = 1'b0;
    overflow = 1'b0;
    append_entry = '0;

    // Take the replayed fence off the head
    if (replay && marker_d) begin
      marker_d = 1'b0;
    end else if (replay && (count_d != '0)) begin
      for (int unsigned slot = 0; slot + 1 < SQ_DEPTH; slot++) queue_d[slot] = queue_d[slot+1];
      count_d = count_d - 1'b1;
    end

    // Lose the unacknowledged replays of a reset to the marker
    collapse = event_reset_q && (open_d != '0);
    if (collapse) begin
      count_d = '0;
      marker_d = 1'b1;
      open_d = '0;
    end
    if (replay) open_d = open_d + 1'b1;

    // Append a served broadcast or a delivery lost to a reset, unless the marker, as it was
    // before this replay, covers it
    if (requeue) begin
      append = 1'b1;
      append_entry = event_delivery_entry_q;
    end
    if (event_append_q) begin
      append = 1'b1;
      append_entry = event_entry_q;
    end
    if (append && !marker_q && !collapse) begin
      if (count_d == SQ_COUNT_W'(SQ_DEPTH)) begin
        overflow = 1'b1;
        count_d = '0;
        marker_d = 1'b1;
      end else begin
        queue_d[count_d] = append_entry;
        count_d = count_d + 1'b1;
      end
    end

    // Discard everything asleep without retention
    if (event_off_q) begin
      count_d = '0;
      marker_d = 1'b0;
      open_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      count_q <= '0;
      marker_q <= 1'b0;
      open_q <= '0;
      delivery_open_q <= 1'b0;
      delivery_entry_q <= '0;
      state_prev_q <= CS_ASLEEP_OFF;
      event_append_q <= 1'b0;
      event_entry_q <= '0;
      event_reset_q <= 1'b0;
      event_ack_q <= 1'b0;
      event_delivery_q <= 1'b0;
      event_delivery_entry_q <= '0;
      event_off_q <= 1'b0;
    end else begin
      queue_q <= queue_d;
      count_q <= count_d;
      marker_q <= marker_d;
      open_q <= open_d;
      delivery_open_q <= delivery_open && !slice_hub_ack && !pwr_hub_reset;
      delivery_entry_q <= delivery_open_entry;
      state_prev_q <= pwr_hub_state;
      event_append_q <= service_start && queueable;
      event_entry_q <= service_entry;
      event_reset_q <= pwr_hub_reset;
      event_ack_q <= slice_hub_ack;
      event_delivery_q <= delivery_open;
      event_delivery_entry_q <= delivery_open_entry;
      event_off_q <= (pwr_hub_state == CS_ASLEEP_OFF);
    end
  end

endmodule
