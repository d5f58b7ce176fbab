// Nofill marks of a fence start, bound into an L1 miss queue

module zt_l1_mq_mark_formal
  import zt_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned FLAGS_W = 0,
    localparam int unsigned KEY_W = VPN_W + 1 + $bits(zt_access_e) + $bits(zt_priv_e)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fence_start,
    input zt_fence_t             fence,
    input logic      [DEPTH-1:0] valid_q,
    input logic      [DEPTH-1:0] alloc,
    input logic      [DEPTH-1:0][KEY_W+FLAGS_W-1:0] key,
    input zt_ctx_t   [DEPTH-1:0] ctx_q,
    input logic      [DEPTH-1:0] nofill_q,
    input zt_l2_req_t            l2_req,
    input logic                  req_load,
    input logic                  send_found,
    input zt_mq_tag_t            send_tag,
    input zt_l2_rsp_t            l2_rsp,
    input logic                  rsp_fill
);

  logic [DEPTH-1:0] covered;
  logic [DEPTH-1:0] waiters;
  logic waiter_marked;
  logic [DEPTH-1:0] entry_marked_q;
  logic req_marked_q;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // Drop the flags that a queue keeps below the privilege in its key
  logic [DEPTH-1:0][KEY_W-1:0] mark_key;

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) mark_key[e] = key[e][KEY_W+FLAGS_W-1:FLAGS_W];
  end

  // Track the entries and requests a fence start covers, as the L1 checkers do
  zt_l1_mark_track #(
      .DEPTH(DEPTH)
  ) u_mark_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .fence_start  (fence_start),
      .fence        (fence),
      .valid_q      (valid_q),
      .alloc        (alloc),
      .key          (mark_key),
      .ctx_q        (ctx_q),
      .l2_req       (l2_req),
      .req_load     (req_load),
      .send_found   (send_found),
      .send_tag     (send_tag),
      .l2_rsp       (l2_rsp),
      .covered      (covered),
      .waiters      (waiters),
      .waiter_marked(waiter_marked),
      .marked_q     (entry_marked_q),
      .req_marked_q (req_marked_q)
  );

  // Mark covered entries and requests, and fill from none of them
  always_comb begin
    if (started_q && rst_n) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (valid_q[e] && entry_marked_q[e]) assert (nofill_q[e]);
      end
      if (l2_req.valid && req_marked_q) assert (l2_req.nofill);
      if (rsp_fill) begin
        assert (l2_rsp.valid && !l2_rsp.nofill);
        assert (!waiter_marked);
      end
    end
  end

  // Reach a response to a marked entry and a marked request
  always_comb begin
    if (started_q && rst_n) begin
      cover ((waiters & valid_q & entry_marked_q) != '0);
      cover (l2_req.valid && req_marked_q);
    end
  end

endmodule

bind zt_dtlb_mq zt_l1_mq_mark_formal #(
    .DEPTH  (DEPTH),
    .FLAGS_W(1)
) u_mark_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .fence_start(fence_start),
    .fence      (fence),
    .valid_q    (entry_valid),
    .alloc      (~entry_valid),
    .key        (entry_key),
    .ctx_q      (ctx_q),
    .nofill_q   (entry_nofill),
    .l2_req     (l2_req),
    .req_load   (req_load),
    .send_found (send_found),
    .send_tag   (send_tag),
    .l2_rsp     (l2_rsp),
    .rsp_fill   (rsp_fill)
);

bind zt_itlb_mq zt_l1_mq_mark_formal #(
    .DEPTH(DEPTH)
) u_mark_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .fence_start(fence_start),
    .fence      (fence),
    .valid_q    (valid_q),
    .alloc      ({hint_alloc, demand_alloc}),
    .key        (key_q),
    .ctx_q      (ctx_q),
    .nofill_q   (nofill_q),
    .l2_req     (l2_req),
    .req_load   (req_load),
    .send_found (send_found),
    .send_tag   (zt_mq_tag_t'(send_index)),
    .l2_rsp     (l2_rsp),
    .rsp_fill   (rsp_fill)
);
