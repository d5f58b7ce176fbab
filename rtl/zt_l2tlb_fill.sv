// L2 TLB fill way choice and write slot

module zt_l2tlb_fill
  import zt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // fill decided at L3
    input logic                       fill_l3,
    // only the key and sets of the slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input zt_l2_op_t                  op_l3,
    /* verilator lint_on UNUSEDSIGNAL */
    input zt_entry_t                  entry_l3,
    input logic                       pref_l3,
    input logic      [   L2_WAYS-1:0] match_l3,
    input logic      [L2_SP_WAYS-1:0] match_sp_l3,
    input logic      [   L2_WAYS-1:0] valid_l3,
    input logic      [L2_SP_WAYS-1:0] valid_sp_l3,

    // replacement victims of the sets at L3
    input logic [L2_WAY_W-1:0] victim_l3,
    input logic                victim_2m_l3,

    // chosen way, for the replacement state
    output logic                touch_l3,
    output logic                touch_sp_l3,
    output logic [L2_WAY_W-1:0] touch_way_l3,

    // write in the next L0 slot
    output zt_l2_write_t write_q
);

  localparam int unsigned WINDOW = 3;

  // Recent write, as far as the way choice needs it
  typedef struct packed {
    logic valid;
    logic sp;
    logic [L2_WAY_W-1:0] way;
    logic [L2_SET_W-1:0] set;
    logic [L2_SP_SET_W-1:0] set_2m;
    logic [L2_SP_SET_W-1:0] set_64k;
    logic [L2_SP_SET_W-1:0] set_1g;
    zt_etag_t tag;
  } recent_t;

  recent_t [WINDOW-1:0] window;
  recent_t [WINDOW-2:0] history_q;
  zt_regime_t regime;
  logic [L2_WAYS-1:0] written;
  logic [L2_WAYS-1:0] own;
  logic [L2_SP_WAYS-1:0] written_sp;
  logic [L2_SP_WAYS-1:0] own_sp;
  logic [L2_WAYS-1:0] match_now;
  logic [L2_SP_WAYS-1:0] match_sp_now;
  logic [L2_WAYS-1:0] valid_now;
  logic [L2_SP_WAYS-1:0] valid_sp_now;
  logic [L2_WAYS-1:0] first;
  logic [L2_SP_WAYS-1:0] first_sp;
  logic [L2_WAYS-1:0] victim;
  logic [L2_SP_WAYS-1:0] victim_sp;
  zt_l2_write_t write_d;

  // Collect the writes that the fill's read could not see
  // A fill reads its set four cycles before its own write, and the writes decided in the
  // three cycles before its decision land after that read. The oldest is applied first.
  always_comb begin
    window[0] = '0;
    window[0].valid = write_q.valid;
    window[0].sp = write_q.sp;
    window[0].way = write_q.way;
    window[0].set = write_q.set;
    window[0].set_2m = write_q.set_2m;
    window[0].set_64k = write_q.set_64k;
    window[0].set_1g = write_q.set_1g;
    window[0].tag = write_q.entry.tag;
    for (int k = 1; k < WINDOW; k++) window[k] = history_q[k-1];
  end

  always_comb begin
    regime = '0;
    regime.s1_bare = op_l3.s1_bare;
    regime.g_bare = op_l3.g_bare;
    written = '0;
    own = '0;
    written_sp = '0;
    own_sp = '0;
    for (int k = WINDOW - 1; k >= 0; k--) begin
      logic same;
      same = zt_entry_match(window[k].tag, op_l3.vpn, op_l3.virt, op_l3.vmid, op_l3.asid, regime);
      if (window[k].valid && !window[k].sp && (window[k].set == op_l3.set)) begin
        written[window[k].way] = 1'b1;
        own[window[k].way] = same;
      end
      if (window[k].valid && window[k].sp) begin
        logic same_index;
        unique case (32'(window[k].way))
          L2_SP_WAY_1G: same_index = (window[k].set_1g == op_l3.set_1g);
          L2_SP_WAY_64K: same_index = (window[k].set_64k == op_l3.set_64k);
          default: same_index = (window[k].set_2m == op_l3.set_2m);
        endcase
        if (same_index) begin
          written_sp[window[k].way[1:0]] = 1'b1;
          own_sp[window[k].way[1:0]] = same;
        end
      end
    end
    match_now = (match_l3 & ~written) | own;
    match_sp_now = (match_sp_l3 & ~written_sp) | own_sp;
    valid_now = valid_l3 | written;
    valid_sp_now = valid_sp_l3 | written_sp;
  end

  // Pick the way
  // A 4 KiB or 2 MiB fill overwrites its own page where it is held, else takes the lowest free way,
  // else the replacement victim. The victim avoids a way written in the window while another way is
  // left. A 64 KiB or 1 GiB fill has one way and replaces the entry at its index.
  always_comb begin
    logic [L2_WAYS-1:0] free_ways;
    logic [L2_SP_WAYS-1:0] free_sp_ways;
    logic [L2_WAYS-1:0] unwritten;
    logic [L2_SP_WAYS-1:0] unwritten_2m;
    first = '0;
    first_sp = '0;
    for (int way = L2_WAYS - 1; way >= 0; way--) begin
      if (match_now[way]) first = L2_WAYS'(1) << way;
    end
    for (int way = L2_SP_WAYS - 1; way >= 0; way--) begin
      if (match_sp_now[way]) first_sp = L2_SP_WAYS'(1) << way;
    end
    free_ways = ~valid_now;
    free_sp_ways = ~valid_sp_now;
    unwritten = ~written;
    unwritten_2m = ~written_sp;
    unwritten_2m[L2_SP_WAY_64K] = 1'b0;
    unwritten_2m[L2_SP_WAY_1G] = 1'b0;
    victim = '0;
    victim_sp = '0;

    unique case (entry_l3.tag.size)
      SIZE_4K: begin
        if (|match_now) begin
          victim = first;
        end else if (|free_ways) begin
          for (int way = L2_WAYS - 1; way >= 0; way--) begin
            if (free_ways[way]) victim = L2_WAYS'(1) << way;
          end
        end else if (written[victim_l3]) begin
          for (int way = L2_WAYS - 1; way >= 0; way--) begin
            if (unwritten[way]) victim = L2_WAYS'(1) << way;
          end
        end else begin
          victim = L2_WAYS'(1) << victim_l3;
        end
      end
      SIZE_2M: begin
        if (|match_sp_now[L2_SP_WAY_64K-1:0]) begin
          victim_sp = first_sp;
        end else if (|free_sp_ways[L2_SP_WAY_64K-1:0]) begin
          for (int way = L2_SP_WAY_64K - 1; way >= 0; way--) begin
            if (free_sp_ways[way]) victim_sp = L2_SP_WAYS'(1) << way;
          end
        end else if (written_sp[{1'b0, victim_2m_l3}] && (|unwritten_2m)) begin
          for (int way = L2_SP_WAY_64K - 1; way >= 0; way--) begin
            if (unwritten_2m[way]) victim_sp = L2_SP_WAYS'(1) << way;
          end
        end else begin
          victim_sp = L2_SP_WAYS'(1) << victim_2m_l3;
        end
      end
      SIZE_64K: victim_sp[L2_SP_WAY_64K] = 1'b1;
      default:  victim_sp[L2_SP_WAY_1G] = 1'b1;
    endcase
  end

  // Form the write
  always_comb begin
    write_d = '0;
    write_d.valid = fill_l3;
    write_d.sp = (entry_l3.tag.size != SIZE_4K);
    write_d.set = op_l3.set;
    write_d.set_2m = op_l3.set_2m;
    write_d.set_64k = op_l3.set_64k;
    write_d.set_1g = op_l3.set_1g;
    write_d.entry = entry_l3;
    write_d.entry.tag.vpn = op_l3.vpn;
    write_d.pref = pref_l3;
    write_d.mshr = op_l3.mshr;
    for (int way = 0; way < L2_WAYS; way++) begin
      if (victim[way]) write_d.way = L2_WAY_W'(way);
    end
    for (int way = 0; way < L2_SP_WAYS; way++) begin
      if (victim_sp[way]) write_d.way = L2_WAY_W'(way);
    end
    write_d.dup = match_now & ~victim;
    write_d.dup_sp = match_sp_now & ~victim_sp;
  end

  // Touch the chosen way; the 64 KiB and 1 GiB ways have no replacement state
  assign touch_l3 = fill_l3 && !(write_d.sp && (32'(write_d.way) >= L2_SP_WAY_64K));
  assign touch_sp_l3 = write_d.sp;
  assign touch_way_l3 = write_d.way;

  // Register the write and keep the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q   <= '0;
      history_q <= '0;
    end else begin
      write_q.valid <= write_d.valid;
      if (write_d.valid) write_q <= write_d;
      history_q[0] <= window[0];
      for (int k = 1; k < WINDOW - 1; k++) history_q[k] <= history_q[k-1];
    end
  end

endmodule
