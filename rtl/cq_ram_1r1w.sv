// One-read one-write flop array

module cq_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  cq_ram_size_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_size_check ();

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (we) begin
      mem_q[waddr] <= wdata;
    end
  end

  // Read port, an address past the last word reading zero
  if (DEPTH == (1 << ADDR_W)) begin : g_full
    assign rdata = mem_q[raddr];
  end else begin : g_partial
    assign rdata = (raddr < ADDR_W'(DEPTH)) ? mem_q[raddr] : '0;
  end

endmodule
