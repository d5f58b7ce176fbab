// Nofill marks of a fence start, bound into an L1 miss queue

module zt_l1_mq_mark_formal
  import zt_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned KEY_W = VPN_W + 1 + $bits(zt_access_e) + $bits(zt_priv_e),
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fence_start,
    input zt_fence_t             fence,
    input logic      [DEPTH-1:0] valid_q,
    input logic      [DEPTH-1:0] alloc,
    input logic      [DEPTH-1:0][KEY_W-1:0] key,
    input zt_ctx_t   [DEPTH-1:0] ctx_q,
    input logic      [DEPTH-1:0] nofill_q,
    input zt_l2_req_t            l2_req,
    input logic                  req_load,
    input logic                  send_found,
    input zt_mq_tag_t            send_tag,
    input zt_l2_rsp_t            l2_rsp,
    input logic                  rsp_fill
);

  // Reference marks: set when a fence start covers the entry or the request
  logic [DEPTH-1:0] entry_marked_q;
  logic req_marked_q;
  logic [DEPTH-1:0] covered;
  logic [DEPTH-1:0] waiters;
  logic [DEPTH-1:0] key_virt;
  zt_vpn_t [DEPTH-1:0] key_vpn;
  logic [INDEX_W-1:0] send_index;
  logic [INDEX_W-1:0] req_index;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // Take VPN and virt from the key, which packs them above the access and privilege
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      key_vpn[e]  = key[e][KEY_W-1-:VPN_W];
      key_virt[e] = key[e][$bits(zt_access_e)+$bits(zt_priv_e)];
    end
    send_index = send_tag[INDEX_W-1:0];
    req_index  = l2_req.tag[INDEX_W-1:0];
  end

  // Find the entries a fence start covers in this cycle
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      covered[e] = fence_start && valid_q[e] && zt_fence_hits_walk(
          fence, key_virt[e], zt_ctx_vmid(ctx_q[e], key_virt[e]),
          zt_ctx_asid(ctx_q[e], key_virt[e]), key_vpn[e], zt_ctx_root_size(ctx_q[e], key_virt[e]));
    end
    waiters = l2_rsp.valid ? l2_rsp.waiters[DEPTH-1:0] : '0;
  end

  // Keep an entry's mark until it is allocated again, and carry it into the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_marked_q <= '0;
      req_marked_q   <= 1'b0;
    end else begin
      entry_marked_q <= (entry_marked_q | covered) & ~alloc;
      if (req_load) begin
        req_marked_q <= send_found && (entry_marked_q[send_index] || covered[send_index]);
      end else if (l2_req.valid) begin
        req_marked_q <= req_marked_q || covered[req_index];
      end
    end
  end

  // Mark covered entries and requests, and fill from none of them
  always_comb begin
    if (started_q && rst_n) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (valid_q[e] && entry_marked_q[e]) assert (nofill_q[e]);
      end
      if (l2_req.valid && req_marked_q) assert (l2_req.nofill);
      if (rsp_fill) begin
        assert (l2_rsp.valid && !l2_rsp.nofill);
        assert ((waiters & valid_q & (entry_marked_q | covered)) == '0);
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
    .DEPTH(DEPTH)
) u_mark_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .fence_start(fence_start),
    .fence      (fence),
    .valid_q    (valid_q),
    .alloc      (alloc_any),
    .key        (entry_key),
    .ctx_q      (ctx_q),
    .nofill_q   (nofill_q),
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
