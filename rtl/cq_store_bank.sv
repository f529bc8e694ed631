// Posterior, channel and check-message bank of one window slot

module cq_store_bank
  import cq_pkg::*;
(
    input logic clk,

    // Requests of every processor and the ones that name this bank
    input logic             [NUM_PROC-1:0] read_owner,
    input cq_var_read_req_t [NUM_PROC-1:0] proc_store_var_req,
    input cq_post_write_t   [NUM_PROC-1:0] proc_store_post_write,
    input logic             [NUM_PROC-1:0] post_select,
    input cq_chan_write_t   [NUM_PROC-1:0] proc_store_chan_write,
    input logic             [NUM_PROC-1:0] chan_select,
    input cq_row_req_t      [NUM_PROC-1:0] proc_store_cmsg_req,
    input cq_cmsg_write_t   [NUM_PROC-1:0] proc_store_cmsg_write,
    input logic             [NUM_PROC-1:0] cmsg_write_select,

    // Read data of this bank
    output cq_post_word_t                            bank_post_word,
    output cq_chan_word_t                            bank_chan_word,
    output cq_cmsg_word_t                            bank_cmsg_word,
    output logic          [COL_BLOCKS-1:0][CIRC-1:0] bank_signs,
    output cq_post_word_t [COL_BLOCKS-1:0]           bank_posts
);

  localparam int unsigned POST_WORD_W = $bits(cq_post_word_t);
  localparam int unsigned CHAN_WORD_W = $bits(cq_chan_word_t);
  localparam int unsigned CMSG_WORD_W = $bits(cq_cmsg_word_t);

  logic          [      CB_W-1:0] post_raddr;
  logic                           post_we0;
  logic          [      CB_W-1:0] post_waddr0;
  cq_post_word_t                  post_wdata0;
  logic                           post_we1;
  logic          [      CB_W-1:0] post_waddr1;
  cq_post_word_t                  post_wdata1;
  cq_post_word_t [COL_BLOCKS-1:0] post_words;
  logic                           chan_we;
  logic          [      CB_W-1:0] chan_waddr;
  cq_chan_word_t                  chan_wdata;
  logic          [     ROW_W-1:0] cmsg_raddr;
  logic                           cmsg_we;
  logic          [     ROW_W-1:0] cmsg_waddr;
  cq_cmsg_word_t                  cmsg_wdata;

  // Take read addresses from the owner of the phase. The request's valid and bank tag stay out
  // of the address, because they settle late in the requesting processor.
  always_comb begin
    post_raddr = '0;
    cmsg_raddr = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      post_raddr |= read_owner[proc] ? proc_store_var_req[proc].col_block : '0;
      cmsg_raddr |= read_owner[proc] ? proc_store_cmsg_req[proc].row : '0;
    end
  end

  // Route even processors to write port 0 and odd ones to port 1
  always_comb begin
    post_we0 = 1'b0;
    post_waddr0 = '0;
    post_wdata0 = '0;
    post_we1 = 1'b0;
    post_waddr1 = '0;
    post_wdata1 = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (proc % 2 == 0) begin
        post_we0 |= post_select[proc];
        post_waddr0 |= post_select[proc] ? proc_store_post_write[proc].col_block : '0;
        post_wdata0 |= post_select[proc] ? proc_store_post_write[proc].post : '0;
      end else begin
        post_we1 |= post_select[proc];
        post_waddr1 |= post_select[proc] ? proc_store_post_write[proc].col_block : '0;
        post_wdata1 |= post_select[proc] ? proc_store_post_write[proc].post : '0;
      end
    end
  end

  // Select channel and message writers by tag
  always_comb begin
    chan_we = 1'b0;
    chan_waddr = '0;
    chan_wdata = '0;
    cmsg_we = 1'b0;
    cmsg_waddr = '0;
    cmsg_wdata = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      chan_we |= chan_select[proc];
      chan_waddr |= chan_select[proc] ? proc_store_chan_write[proc].col_block : '0;
      chan_wdata |= chan_select[proc] ? proc_store_chan_write[proc].chan : '0;
      cmsg_we |= cmsg_write_select[proc];
      cmsg_waddr |= cmsg_write_select[proc] ? proc_store_cmsg_write[proc].row : '0;
      cmsg_wdata |= cmsg_write_select[proc] ? proc_store_cmsg_write[proc].word : '0;
    end
  end

  // Posterior array
  cq_ram_1r2w #(
      .WIDTH(POST_WORD_W),
      .DEPTH(COL_BLOCKS)
  ) u_post_ram (
      .clk   (clk),
      .we0   (post_we0),
      .waddr0(post_waddr0),
      .wdata0(post_wdata0),
      .we1   (post_we1),
      .waddr1(post_waddr1),
      .wdata1(post_wdata1),
      .raddr (post_raddr),
      .rdata (bank_post_word),
      .words (post_words)
  );

  // Channel term array
  cq_ram_1r1w #(
      .WIDTH(CHAN_WORD_W),
      .DEPTH(COL_BLOCKS)
  ) u_chan_ram (
      .clk  (clk),
      .we   (chan_we),
      .waddr(chan_waddr),
      .wdata(chan_wdata),
      .raddr(post_raddr),
      .rdata(bank_chan_word)
  );

  // Check-message array
  cq_ram_1r1w #(
      .WIDTH(CMSG_WORD_W),
      .DEPTH(BLOCK_ROWS)
  ) u_cmsg_ram (
      .clk  (clk),
      .we   (cmsg_we),
      .waddr(cmsg_waddr),
      .wdata(cmsg_wdata),
      .raddr(cmsg_raddr),
      .rdata(bank_cmsg_word)
  );

  // Take every posterior and its sign for the commit capture
  assign bank_posts = post_words;

  for (genvar block = 0; block < COL_BLOCKS; block++) begin : g_block
    for (genvar lane = 0; lane < CIRC; lane++) begin : g_lane
      assign bank_signs[block][lane] = post_words[block][lane][POST_W-1];
    end
  end

endmodule
