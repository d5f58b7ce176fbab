// Walker PMP check and AR issue

module zt_ptw_issue
  import zt_pkg::*;
#(
    parameter  int unsigned WALK_CTX = WALK_CTX_DEFAULT,
    localparam int unsigned CTX_W    = (WALK_CTX > 1) ? $clog2(WALK_CTX) : 1
) (
    input logic clk,
    input logic rst_n,

    // PTE address to check, from the step pipeline
    input logic             check_valid,
    input logic [CTX_W-1:0] check_index,
    input logic [ PA_W-1:0] check_addr,

    // PTE address to check for an atomic, taken only while no read is checked
    input logic             write_check_valid,
    input logic [CTX_W-1:0] write_check_index,
    input logic [ PA_W-1:0] write_check_addr,

    // contexts
    input logic [WALK_CTX-1:0]           ctx_waiting,
    input logic [WALK_CTX-1:0]           ctx_cancel,
    input logic [WALK_CTX-1:0]           ctx_kill,
    input logic [WALK_CTX-1:0]           ctx_demand,
    input logic [WALK_CTX-1:0]           ctx_prefetch,
    input logic [WALK_CTX-1:0][PA_W-1:0] ctx_addr,

    // PMP answer of the context checked last cycle
    output logic             answer_valid,
    output logic [CTX_W-1:0] answer_index,
    output logic             answer_allow,
    output logic             write_answer_valid,
    output logic [CTX_W-1:0] write_answer_index,

    // AR grant and handshake
    output logic             ar_load,
    output logic [CTX_W-1:0] ar_index,
    output logic             ar_handshake,
    output logic             ar_prefetch,

    // PMP/PMA check and AXI AR channel
    output zt_pmp_req_t ptw_pmp_req,
    input  zt_pmp_rsp_t pmp_ptw_rsp,
    output logic        ptw_mem_arvalid,
    input  logic        mem_ptw_arready,
    output zt_axi_ar_t  ptw_mem_ar
);

  localparam logic [2:0] AXI_SIZE_8B = 3'd3;
  localparam logic [2:0] AXI_PROT_PRIV_DATA = 3'b001;

  logic                      check_valid_q;
  logic       [   CTX_W-1:0] check_index_q;
  logic       [    PA_W-1:0] check_addr_q;
  logic                      answer_valid_q;
  logic       [   CTX_W-1:0] answer_index_q;
  logic                      answer_take;
  logic       [WALK_CTX-1:0] ar_request;
  logic       [WALK_CTX-1:0] ar_late_request;
  logic                      ar_grant_valid;
  logic                      arvalid_q;
  zt_axi_ar_t                ar_q;
  logic                      ar_prefetch_q;
  logic                      write_check_valid_q;
  logic       [   CTX_W-1:0] write_check_index_q;
  logic       [    PA_W-1:0] write_check_addr_q;
  logic                      write_answer_valid_q;
  logic       [   CTX_W-1:0] write_answer_index_q;

  // Check the PTE address, answer one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q  <= 1'b0;
      answer_valid_q <= 1'b0;
    end else begin
      check_valid_q  <= check_valid;
      answer_valid_q <= check_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_index_q <= '0;
      check_addr_q  <= '0;
    end else if (check_valid) begin
      check_index_q <= check_index;
      check_addr_q  <= check_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_index_q <= '0;
    else if (check_valid_q) answer_index_q <= check_index_q;
  end

  // Check an atomic's PTE address for a write in a cycle without a read check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_check_valid_q  <= 1'b0;
      write_answer_valid_q <= 1'b0;
    end else begin
      write_check_valid_q  <= write_check_valid && !check_valid;
      write_answer_valid_q <= write_check_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_check_index_q  <= '0;
      write_check_addr_q   <= '0;
      write_answer_index_q <= '0;
    end else begin
      if (write_check_valid && !check_valid) begin
        write_check_index_q <= write_check_index;
        write_check_addr_q  <= write_check_addr;
      end
      if (write_check_valid_q) write_answer_index_q <= write_check_index_q;
    end
  end

  assign ptw_pmp_req.valid = check_valid_q || write_check_valid_q;
  assign ptw_pmp_req.addr = write_check_valid_q ? write_check_addr_q : check_addr_q;
  assign ptw_pmp_req.write = write_check_valid_q;
  assign write_answer_valid = write_answer_valid_q;
  assign write_answer_index = write_answer_index_q;

  assign answer_valid = answer_valid_q;
  assign answer_index = answer_index_q;
  assign answer_allow = pmp_ptw_rsp.valid && pmp_ptw_rsp.allow;

  // Arbitrate AR, demand before prefetch. The answered context requests only when the answer
  // allows it, so the arbiter picks with and without it and the answer selects the grant. A
  // context killed in this cycle does not request.
  assign answer_take = answer_valid_q && !ctx_cancel[answer_index_q] && !ctx_kill[answer_index_q];

  always_comb begin
    for (int i = 0; i < WALK_CTX; i++) begin
      ar_request[i] = ctx_waiting[i] && !ctx_cancel[i] && !ctx_kill[i];
      ar_late_request[i] = answer_take && (answer_index_q == CTX_W'(i));
    end
  end

  zt_ptw_arb #(
      .COUNT(WALK_CTX)
  ) u_ar_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ar_request),
      .urgent      (ctx_demand),
      .late_request(ar_late_request),
      .late_select (answer_allow),
      .advance     (ar_load),
      .grant_valid (ar_grant_valid),
      .grant_index (ar_index)
  );

  assign ar_load = ar_grant_valid && (!arvalid_q || mem_ptw_arready);
  assign ar_handshake = arvalid_q && mem_ptw_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_load || ar_handshake) begin
      arvalid_q <= ar_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q <= '0;
      ar_prefetch_q <= 1'b0;
    end else if (ar_load) begin
      ar_q.id <= AXI_ID_W'(ar_index);
      ar_q.addr <= ctx_addr[ar_index];
      ar_q.len <= 8'd0;
      ar_q.size <= AXI_SIZE_8B;
      ar_q.burst <= AXI_BURST_INCR;
      ar_q.prot <= AXI_PROT_PRIV_DATA;
      ar_prefetch_q <= ctx_prefetch[ar_index];
    end
  end

  assign ptw_mem_arvalid = arvalid_q;
  assign ptw_mem_ar = ar_q;
  assign ar_prefetch = ar_prefetch_q;

endmodule
