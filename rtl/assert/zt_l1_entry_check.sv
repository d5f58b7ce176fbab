// L1 entry overlap and retention checks

module zt_l1_entry_check
  import zt_pkg::*;
#(
    parameter int unsigned ENTRIES = DTLB_ENTRIES_DEFAULT
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ret_rst_n,
    input logic                    armed,
    input logic                    ret_armed,
    input logic                    ret_hold,
    input logic      [ENTRIES-1:0] valid_q,
    input zt_entry_t [ENTRIES-1:0] entry_q,
    input logic      [ENTRIES-1:0] fill_onehot,
    input logic      [ENTRIES-1:0] slot_q
);

  // Overlap of two held tags, written apart from the design's own
  function automatic logic overlapping(input zt_etag_t a, input zt_etag_t b);
    logic [VPN_W-1:0] mask;
    if (a.virt != b.virt || a.s1_bare != b.s1_bare || a.g_bare != b.g_bare) return 1'b0;
    if (a.virt && a.vmid != b.vmid) return 1'b0;
    if (!a.glob && !b.glob && a.asid != b.asid) return 1'b0;
    mask = '1;
    if (a.size > SIZE_4K || b.size > SIZE_4K) mask[3:0] = '0;
    if (a.size > SIZE_64K || b.size > SIZE_64K) mask[8:4] = '0;
    if (a.size > SIZE_2M || b.size > SIZE_2M) mask[17:9] = '0;
    if (a.size > SIZE_1G || b.size > SIZE_1G) mask[26:18] = '0;
    return ((a.vpn ^ b.vpn) & mask) == '0;
  endfunction

  logic [ENTRIES-1:0] written_q;

  // Compare the entry written last cycle with every other held entry
  always_ff @(posedge clk) written_q <= fill_onehot & {ENTRIES{!ret_hold}};

  always_ff @(posedge clk) begin
    if (armed && ret_armed && rst_n && ret_rst_n && (|written_q)) begin
      int unsigned written;
      written = 0;
      for (int unsigned i = 0; i < ENTRIES; i++) if (written_q[i]) written = i;
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        a_no_overlap :
        assert (!(j != written && valid_q[written] && valid_q[j] && overlapping(
            entry_q[written].tag, entry_q[j].tag
        )))
        else $error("entries %0d and %0d overlap", written, j);
      end
    end
  end

  // Fill slot chosen a cycle ahead, never the entry written last cycle
  a_slot_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot(slot_q))
  else $error("fill slot %b is not one entry", slot_q);

  a_slot_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || !ret_armed)
      (fill_onehot & {ENTRIES{!ret_hold}} & written_q) == '0)
  else $error("fill written into the entry filled in the cycle before");

  // Retention flops frozen under ret_hold
  a_hold_valid :
  assert property (@(posedge clk) disable iff (!ret_rst_n || !ret_armed) $past(
      ret_hold
  ) |-> $stable(
      valid_q
  ))
  else $error("entry valid bits changed under ret_hold");

  a_hold_entries :
  assert property (@(posedge clk) disable iff (!ret_rst_n || !ret_armed) $past(
      ret_hold
  ) |-> $stable(
      entry_q
  ))
  else $error("entries changed under ret_hold");

endmodule
