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

  // Cycles between the clamp and the reset, on entry and on exit, less one
  localparam int unsigned GUARD_CYCLES = 2;
  // Cycles between the port close and the clamp, less one. The power agent sees the close
  // through a synchronizer, so a wake pulse it sends before then must pass the slice first.
  localparam int unsigned CLOSE_CYCLES = 2;
  localparam int unsigned COUNT_MAX = (GUARD_CYCLES > CLOSE_CYCLES) ? GUARD_CYCLES : CLOSE_CYCLES;
  localparam int unsigned COUNT_W = $clog2(COUNT_MAX + 1);

  typedef enum logic [2:0] {
    SEQ_RUN = 3'd0,
    SEQ_CLOSE = 3'd1,
    SEQ_ENTER = 3'd2,
    SEQ_RESET = 3'd3,
    SEQ_EXIT = 3'd4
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
  logic ret_req_d;
  logic again_q;
  logic again_d;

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

  // Close the ports, then clamp and freeze retention writes, then reset; release in reverse
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    unique case (state_q)
      SEQ_RUN: begin
        if (core_rst_req) begin
          state_d = SEQ_CLOSE;
          count_d = COUNT_W'(CLOSE_CYCLES);
        end
      end
      SEQ_CLOSE: begin
        if (count_q == '0) begin
          state_d = SEQ_ENTER;
          count_d = COUNT_W'(GUARD_CYCLES);
        end else begin
          count_d = count_q - 1'b1;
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
        if (count_q != '0) begin
          count_d = count_q - 1'b1;
        end else if (again_q || core_rst_req) begin
          state_d = SEQ_ENTER;
          count_d = COUNT_W'(GUARD_CYCLES);
        end else begin
          state_d = SEQ_RUN;
        end
      end
      default: state_d = SEQ_RESET;
    endcase
  end

  // Hold a request that comes after the slice reset has released, and reset again after the
  // exit, because the slice already runs. The clamp stays up in between.
  assign again_d = (state_q == SEQ_EXIT) && (again_q || core_rst_req) && (state_d == SEQ_EXIT);

  // Collect the retention request of the reset in service, and in the exit that of the next one
  always_comb begin
    unique case (state_q)
      SEQ_RUN: ret_req_d = core_rst_req && core_ret_req;
      SEQ_RESET: ret_req_d = (state_d == SEQ_EXIT) ? 1'b0 : (ret_req_q || core_ret_req);
      default: ret_req_d = ret_req_q || core_ret_req;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_RESET;
      count_q <= '0;
      ret_req_q <= 1'b1;
      again_q <= 1'b0;
      slice_rst_n <= 1'b0;
      slice_ret_rst_n <= 1'b0;
      slice_clamp <= 1'b1;
      slice_ret_hold <= 1'b1;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      ret_req_q <= ret_req_d;
      again_q <= again_d;
      slice_rst_n <= !(state_d == SEQ_RESET);
      slice_ret_rst_n <= !(state_d == SEQ_RESET && (ret_req_q || core_ret_req));
      slice_clamp <= (state_d != SEQ_RUN) && (state_d != SEQ_CLOSE);
      slice_ret_hold <= (state_d != SEQ_RUN) && (state_d != SEQ_CLOSE);
    end
  end

  // Close the core's ports at once on a reset, because the slice resets only later
  always_ff @(posedge clk or negedge core_rst_n_held) begin
    if (!core_rst_n_held) slice_ports_open <= 1'b0;
    else slice_ports_open <= (state_d == SEQ_RUN);
  end

endmodule
