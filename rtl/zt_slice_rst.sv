// Slice reset sequencer

module zt_slice_rst
  import zt_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic core_rst_n,
    input  logic core_ret_rst_n,
    output logic slice_rst_n,
    output logic slice_ret_rst_n,
    output logic slice_clamp,
    output logic slice_ret_hold,
    output logic slice_ports_open
);

  // Cycles between the clamp and the reset, on entry and on exit
  localparam int unsigned GUARD_CYCLES = 2;
  localparam int unsigned COUNT_W = $clog2(GUARD_CYCLES + 1);

  typedef enum logic [1:0] {
    SEQ_RUN = 2'd0,
    SEQ_ENTER = 2'd1,
    SEQ_RESET = 2'd2,
    SEQ_EXIT = 2'd3
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e state_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic core_rst_req;
  logic core_ret_req;
  logic core_rst_n_held;
  logic core_ret_rst_n_held;
  logic core_rst_n_sync;
  logic core_ret_rst_n_sync;
  logic ret_req_q;

  // Catch reset pulses of any width, then synchronize both edges for the sequencer
  zt_rst_sync u_hold_core (
      .clk        (clk),
      .rst_n_async(core_rst_n && rst_n),
      .rst_n_sync (core_rst_n_held)
  );

  zt_rst_sync u_hold_ret (
      .clk        (clk),
      .rst_n_async(core_ret_rst_n && rst_n),
      .rst_n_sync (core_ret_rst_n_held)
  );

  zt_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async(core_rst_n_held),
      .data_sync (core_rst_n_sync)
  );

  zt_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_ret (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_async(core_ret_rst_n_held),
      .data_sync (core_ret_rst_n_sync)
  );

  assign core_rst_req = !core_rst_n_sync;
  assign core_ret_req = !core_ret_rst_n_sync;

  // Clamp and freeze retention writes first, reset later; release in reverse
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    unique case (state_q)
      SEQ_RUN: begin
        if (core_rst_req) begin
          state_d = SEQ_ENTER;
          count_d = COUNT_W'(GUARD_CYCLES);
        end
      end
      SEQ_ENTER: begin
        if (count_q == '0) state_d = SEQ_RESET;
        else count_d = count_q - 1'b1;
      end
      SEQ_RESET: begin
        if (!core_rst_req) begin
          state_d = SEQ_EXIT;
          count_d = COUNT_W'(GUARD_CYCLES);
        end
      end
      SEQ_EXIT: begin
        if (count_q == '0) state_d = SEQ_RUN;
        else count_d = count_q - 1'b1;
      end
      default: state_d = SEQ_RESET;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_RESET;
      count_q <= '0;
      ret_req_q <= 1'b1;
      slice_rst_n <= 1'b0;
      slice_ret_rst_n <= 1'b0;
      slice_clamp <= 1'b1;
      slice_ret_hold <= 1'b1;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      if (state_q == SEQ_ENTER) ret_req_q <= core_ret_req;
      else if (state_q == SEQ_RESET) ret_req_q <= ret_req_q || core_ret_req;
      else if (state_q == SEQ_RUN) ret_req_q <= 1'b0;
      slice_rst_n <= !(state_d == SEQ_RESET);
      slice_ret_rst_n <= !(state_d == SEQ_RESET && (ret_req_q || core_ret_req));
      slice_clamp <= (state_d != SEQ_RUN);
      slice_ret_hold <= (state_d != SEQ_RUN);
    end
  end

  // Close the core's ports at once on a reset, because the slice resets only later
  always_ff @(posedge clk or negedge core_rst_n_held) begin
    if (!core_rst_n_held) slice_ports_open <= 1'b0;
    else slice_ports_open <= (state_d == SEQ_RUN);
  end

endmodule
