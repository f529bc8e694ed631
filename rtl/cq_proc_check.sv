// Window processor check node

module cq_proc_check
  import cq_pkg::*;
  import cq_proc_pkg::*;
(
    input logic clk,

    input logic [NORM_W-1:0] cfg_check_norm,

    input cq_cn_update_t read_check_update,

    input  logic          writeback_check_acc,
    output cq_cmsg_word_t check_writeback_word
);

  cq_cmsg_word_t [NUM_ACC-1:0] acc_q;
  cq_cmsg_word_t               updated;

  // Update the two minima, index, signs and parity. Entries may arrive out of table order, so a
  // tie with the first minimum goes to the lower entry, as in-order arrival would give.
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      cq_cmsg_t base;
      if (read_check_update.first) begin
        base = '0;
        base.min1 = MAG_W'(MAG_MAX);
        base.min2 = MAG_W'(MAG_MAX);
      end else begin
        base = acc_q[read_check_update.acc][k];
      end
      updated[k] = base;
      if ((read_check_update.mag[k] < base.min1) ||
          ((read_check_update.mag[k] == base.min1) && (read_check_update.entry < base.index))) begin
        updated[k].min2  = base.min1;
        updated[k].min1  = read_check_update.mag[k];
        updated[k].index = read_check_update.entry;
      end else if (read_check_update.mag[k] < base.min2) begin
        updated[k].min2 = read_check_update.mag[k];
      end
      updated[k].signs[read_check_update.entry] = read_check_update.sign[k];
      updated[k].parity = base.parity ^ read_check_update.sign[k];

      // Scale the minima and add the syndrome with the last entry of the layer
      if (read_check_update.last) begin
        updated[k].min1 = normalize(updated[k].min1, cfg_check_norm);
        updated[k].min2 = normalize(updated[k].min2, cfg_check_norm);
        updated[k].parity = base.parity ^ read_check_update.sign[k] ^ read_check_update.syndrome[k];
      end
    end
  end

  // Hold two layers, one in the read stages and one in write-back
  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_ACC; a++) begin
      if (read_check_update.valid && (read_check_update.acc == 1'(a))) begin
        acc_q[a] <= updated;
      end
    end
  end

  assign check_writeback_word = acc_q[writeback_check_acc];

endmodule
