// One-read one-write RAM with a registered read

module cq_ram_1r1w_reg
  import cq_pkg::FLOP_ARRAY_BITS;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Arrays past the flop limit tile the ASAP7 register file macro
  localparam int unsigned MACRO_WIDTH = 46;
  localparam int unsigned MACRO_DEPTH = 32;
  localparam int unsigned MACRO_ADDR_W = 5;
  localparam int unsigned TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = TILES * MACRO_WIDTH;

  // Note that rdata holds the word read in the previous cycle only when re was high then.
  // The macros give no defined word after a cycle without a read, nor after a read of the word
  // being written in the same cycle.
  if (WIDTH * DEPTH <= FLOP_ARRAY_BITS) begin : g_flops
    logic [WIDTH-1:0] array_rdata;
    logic [WIDTH-1:0] rdata_q;

    // Flop array
    cq_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_array (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .raddr(raddr),
        .rdata(array_rdata)
    );

    // Register the read
    always_ff @(posedge clk) begin
      if (re) begin
        rdata_q <= array_rdata;
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros
    if (DEPTH > MACRO_DEPTH) begin : g_too_deep
      $error("cq_ram_1r1w_reg: %0d words exceed the macro depth of %0d", DEPTH, MACRO_DEPTH);
    end

    logic [PADDED_W-1:0] wdata_padded;
    // verilator lint_off UNUSEDSIGNAL
    // The last macro is only partly filled
    logic [PADDED_W-1:0] rdata_padded;
    // verilator lint_on UNUSEDSIGNAL
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [MACRO_ADDR_W-1:0] raddr_macro;

    assign wdata_padded = PADDED_W'(wdata);
    assign waddr_macro  = MACRO_ADDR_W'(waddr);
    assign raddr_macro  = MACRO_ADDR_W'(raddr);

    // Tile the width, every macro on the same addresses
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr_macro),
          .rdata_out(rdata_padded[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr_macro),
          .wdata_in (wdata_padded[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end

    assign rdata = rdata_padded[WIDTH-1:0];
  end

endmodule
