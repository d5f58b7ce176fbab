// Walk-cache entry store

module zt_wcache_store #(
    parameter int unsigned ENTRIES = 8,
    parameter type entry_t = logic,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 fill,
    input  entry_t               fill_entry,
    input  logic   [ENTRIES-1:0] overlap,
    input  logic   [ENTRIES-1:0] valid,
    input  logic   [INDEX_W-1:0] victim,
    output logic   [ENTRIES-1:0] write,
    output entry_t [ENTRIES-1:0] entry_q
);

  logic [INDEX_W-1:0] fill_index;

  function automatic logic [INDEX_W-1:0] first_one(input logic [ENTRIES-1:0] bits);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) if (bits[i]) index = INDEX_W'(i);
    return index;
  endfunction

  // Write over the entry that holds the key, else over an invalid entry or the victim
  always_comb begin
    if (|overlap) fill_index = first_one(overlap);
    else if (!(&valid)) fill_index = first_one(~valid);
    else fill_index = victim;
    write = '0;
    if (fill) write[fill_index] = 1'b1;
  end

  // Store entries
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) entry_q[e] <= '0;
      else if (write[e]) entry_q[e] <= fill_entry;
    end
  end

endmodule
