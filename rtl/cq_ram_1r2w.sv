// Two-write one-read flop array

module cq_ram_1r2w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk,
    input  logic                         we0,
    input  logic [ADDR_W-1:0]            waddr0,
    input  logic [ WIDTH-1:0]            wdata0,
    input  logic                         we1,
    input  logic [ADDR_W-1:0]            waddr1,
    input  logic [ WIDTH-1:0]            wdata1,
    input  logic [ADDR_W-1:0]            raddr,
    output logic [ WIDTH-1:0]            rdata,
    output logic [ DEPTH-1:0][WIDTH-1:0] words
);

  cq_ram_size_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_size_check ();

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;

  // Write ports, port 1 wins a collision that the checker reports
  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    logic hit0;
    logic hit1;

    assign hit0 = we0 && (waddr0 == ADDR_W'(word));
    assign hit1 = we1 && (waddr1 == ADDR_W'(word));

    always_ff @(posedge clk) begin
      if (hit0 || hit1) begin
        mem_q[word] <= hit1 ? wdata1 : wdata0;
      end
    end
  end

  // Read ports, an address past the last word reading zero
  if (DEPTH == (1 << ADDR_W)) begin : g_full
    assign rdata = mem_q[raddr];
  end else begin : g_partial
    assign rdata = (raddr < ADDR_W'(DEPTH)) ? mem_q[raddr] : '0;
  end
  assign words = mem_q;

endmodule
