// L2 TLB fill write assertions

/* verilator lint_off UNUSEDSIGNAL */
module zt_l2tlb_fill_checker
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          fill_l3,
    input zt_l2_write_t                  write_d,
    input zt_l2_write_t                  write_q,
    input logic         [   L2_WAYS-1:0] written,
    input logic         [   L2_WAYS-1:0] own,
    input logic         [L2_SP_WAYS-1:0] written_sp,
    input logic         [L2_SP_WAYS-1:0] own_sp
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic checks_off;

  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checks_off = !rst_n || !reset_seen;

  // A decided fill is written in the next slot
  a_write_next :
  assert property (@(posedge clk) disable iff (checks_off) fill_l3 |=> write_q.valid)
  else $error("zt_l2tlb_fill: decided fill not written in the next slot");

  // A 4 KiB fill never overwrites another page that was written since its read
  a_keep_recent :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_l3 && !write_d.sp |-> !written[write_d.way] || own[write_d.way])
  else $error("zt_l2tlb_fill: fill overwrote way %0d written since its read", write_d.way);

  // The written way is never also cleared as a copy
  a_dup_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_l3 |-> (write_d.sp ? !write_d.dup_sp[write_d.way[1:0]] : !write_d.dup[write_d.way]))
  else $error("zt_l2tlb_fill: written way also cleared as a copy");

  // Superpages go to their own ways: 64 KiB to way 2, 1 GiB to way 3, 2 MiB to ways 0 and 1
  a_sp_way :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_l3 && write_d.sp |->
      ((write_d.entry.tag.size == SIZE_1G) == (32'(write_d.way) == L2_SP_WAY_1G)) &&
      ((write_d.entry.tag.size == SIZE_64K) == (32'(write_d.way) == L2_SP_WAY_64K)))
  else
    $error(
        "zt_l2tlb_fill: superpage of size %0d written to way %0d",
        write_d.entry.tag.size,
        write_d.way
    );

endmodule

bind zt_l2tlb_fill zt_l2tlb_fill_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .fill_l3   (fill_l3),
    .write_d   (write_d),
    .write_q   (write_q),
    .written   (written),
    .own       (own),
    .written_sp(written_sp),
    .own_sp    (own_sp)
);
