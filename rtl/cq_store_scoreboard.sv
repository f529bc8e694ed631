// Pending-write scoreboard

module cq_store_scoreboard
  import cq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [NUM_BANKS-1:0][COL_BLOCKS-1:0] read_block_set,
    input  logic [NUM_BANKS-1:0][COL_BLOCKS-1:0] write_block_clear,
    output logic [NUM_BANKS-1:0][COL_BLOCKS-1:0] pending
);

  logic [NUM_BANKS-1:0][COL_BLOCKS-1:0] pending_q;

  // Set on an accepted read and clear on its write-back
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar block = 0; block < COL_BLOCKS; block++) begin : g_block
      logic update;

      assign update = read_block_set[bank][block] || write_block_clear[bank][block];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q[bank][block] <= 1'b0;
        end else if (update) begin
          pending_q[bank][block] <= read_block_set[bank][block];
        end
      end
    end
  end

  assign pending = pending_q;

endmodule
