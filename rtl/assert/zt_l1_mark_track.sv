// Miss-queue nofill mark tracking for checkers

module zt_l1_mark_track
  import zt_pkg::*;
#(
    parameter  int unsigned DEPTH   = DTLB_MQ_DEPTH,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned KEY_W   = VPN_W + 1 + $bits(zt_access_e) + $bits(zt_priv_e)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              fence_start,
    input  zt_fence_t                         fence,
    input  logic       [DEPTH-1:0]            valid_q,
    input  logic       [DEPTH-1:0]            alloc,
    input  logic       [DEPTH-1:0][KEY_W-1:0] key,
    input  zt_ctx_t    [DEPTH-1:0]            ctx_q,
    input  zt_l2_req_t                        l2_req,
    input  logic                              req_load,
    input  logic                              send_found,
    input  zt_mq_tag_t                        send_tag,
    input  zt_l2_rsp_t                        l2_rsp,
    output logic       [DEPTH-1:0]            covered,
    output logic       [DEPTH-1:0]            waiters,
    output logic                              waiter_marked,
    output logic       [DEPTH-1:0]            marked_q,
    output logic                              req_marked_q
);

  logic [DEPTH-1:0] key_virt;
  zt_vpn_t [DEPTH-1:0] key_vpn;
  logic [INDEX_W-1:0] send_index;
  logic [INDEX_W-1:0] req_index;

  // Take VPN and virt from the key, which packs them above the access and privilege
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      key_vpn[e]  = key[e][KEY_W-1-:VPN_W];
      key_virt[e] = key[e][$bits(zt_access_e)+$bits(zt_priv_e)];
    end
    send_index = send_tag[INDEX_W-1:0];
    req_index  = l2_req.tag[INDEX_W-1:0];
  end

  // Find the entries a fence start covers in this cycle, and the marked waiters of an answer
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      covered[e] = fence_start && valid_q[e] && zt_fence_hits_walk(
          fence,
          key_virt[e],
          zt_ctx_vmid(ctx_q[e], key_virt[e]),
          zt_ctx_asid(ctx_q[e], key_virt[e]),
          key_vpn[e],
          zt_ctx_root_size(ctx_q[e], key_virt[e])
      );
    end
    waiters = l2_rsp.valid ? l2_rsp.waiters[DEPTH-1:0] : '0;
    waiter_marked = (waiters & valid_q & (marked_q | covered)) != '0;
  end

  // Keep an entry's mark until it is allocated again, and carry it into the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q     <= '0;
      req_marked_q <= 1'b0;
    end else begin
      marked_q <= (marked_q | covered) & ~alloc;
      if (req_load) begin
        req_marked_q <= send_found && (marked_q[send_index] || covered[send_index]);
      end else if (l2_req.valid) begin
        req_marked_q <= req_marked_q || covered[req_index];
      end
    end
  end

endmodule
