// L2 TLB fence drain tracking

module zt_l2tlb_drain
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // clears
    input logic flash,
    input logic fence_l3,
    input logic fence_in_flight,

    // walk answers
    input logic                       mshr_answer,
    input zt_mshr_id_t                mshr_answer_id,
    input logic        [L2_MSHRS-1:0] mshr_valid,
    input logic        [L2_MSHRS-1:0] mshr_unanswered,
    input logic        [L2_MSHRS-1:0] mshr_stored,

    // drain step
    input  logic drain_req,
    output logic drain_done
);

  // A lookup that read the valid bits in the cycle of a clear leaves L3 three cycles later
  localparam logic [1:0] DRAIN_DELAY = 2'd3;

  logic armed_q;
  logic [L2_MSHRS-1:0] mask_q;
  logic [1:0] count_q;
  logic [L2_MSHRS-1:0] answered_now;

  // Wait for every lookup that read valid bits at or before the last clear, and for every walk
  // answer that had arrived when the drain started
  always_comb begin
    answered_now = '0;
    if (mshr_answer) answered_now[mshr_answer_id] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      mask_q  <= '0;
      count_q <= '0;
    end else begin
      if (flash || fence_l3) count_q <= DRAIN_DELAY;
      else if (count_q != '0) count_q <= count_q - 2'd1;
      if (drain_req && drain_done) begin
        armed_q <= 1'b0;
      end else if (drain_req && !armed_q) begin
        armed_q <= 1'b1;
        mask_q  <= (mshr_unanswered | mshr_stored) & ~answered_now;
      end else begin
        mask_q <= mask_q & mshr_valid & ~answered_now;
      end
    end
  end

  assign drain_done = drain_req && armed_q && (mask_q == '0) && (count_q == '0) && !fence_in_flight;

endmodule
