// Window processor check node

module cq_proc_check
  import cq_pkg::*;
  import cq_proc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NORM_W-1:0] cfg_check_norm,

    input cq_cn_update_t read_check_update,
    input cq_cn_finish_t read_check_finish,

    input  logic          [   CIRC-1:0] writeback_check_acc,
    output cq_cmsg_word_t               check_writeback_word,
    output cq_cmsg_word_t [NUM_ACC-1:0] check_writeback_acc_words
);

  cq_cmsg_word_t [NUM_ACC-1:0]            acc_q;
  cq_cmsg_word_t                          updated;
  cq_cmsg_word_t                          finished;
  logic          [  MAG_MAX:0][MAG_W-1:0] scaled_table;
  logic          [  MAG_MAX:0][MAG_W-1:0] scaled_q;

  // Scale every magnitude ahead, so that the late magnitude only selects its scaled value. The
  // table is registered, because the factor changes only at a swap, when no layer is in flight,
  // and the path from the factor through the table into an accumulator was too long.
  always_comb begin
    for (int m = 0; m <= MAG_MAX; m++) begin
      scaled_table[m] = normalize(MAG_W'(m), cfg_check_norm);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_q <= '0;
    end else begin
      scaled_q <= scaled_table;
    end
  end

  // Update the two minima, index, signs and parity. Entries may arrive out of table order, so a
  // tie with the first minimum goes to the lower entry, as in-order arrival would give. With the
  // finishing entry the minima are also scaled, each candidate apart, so that the scaling runs
  // beside the compare.
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      cq_cmsg_t base;
      logic [MAG_W-1:0] magnitude;
      logic take_first;
      logic take_second;
      logic [MAG_W-1:0] magnitude_scaled;
      logic [MAG_W-1:0] min1_scaled;
      logic [MAG_W-1:0] min2_scaled;
      if (read_check_update.first) begin
        base = '0;
        base.min1 = MAG_W'(MAG_MAX);
        base.min2 = MAG_W'(MAG_MAX);
      end else begin
        base = acc_q[read_check_update.acc][k];
      end
      magnitude = read_check_update.mag[k];
      take_first = (magnitude < base.min1) ||
          ((magnitude == base.min1) && (read_check_update.entry < base.index));
      take_second = !take_first && (magnitude < base.min2);
      magnitude_scaled = scaled_q[magnitude];
      min1_scaled = scaled_q[base.min1];
      min2_scaled = scaled_q[base.min2];

      updated[k] = base;
      if (read_check_update.finish) begin
        updated[k].min1 = take_first ? magnitude_scaled : min1_scaled;
        updated[k].min2 = take_first ? min1_scaled : take_second ? magnitude_scaled : min2_scaled;
      end else begin
        updated[k].min1 = take_first ? magnitude : base.min1;
        updated[k].min2 = take_first ? base.min1 : take_second ? magnitude : base.min2;
      end
      if (take_first) begin
        updated[k].index = read_check_update.entry;
      end
      updated[k].signs[read_check_update.entry] = read_check_update.sign[k];
      updated[k].parity = base.parity ^ read_check_update.sign[k] ^
          (read_check_update.finish && read_check_update.syndrome[k]);
    end
  end

  // Finish a layer whose last entry was taken earlier
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      cq_cmsg_t base;
      base = acc_q[read_check_finish.acc][k];
      finished[k] = base;
      finished[k].min1 = scaled_q[base.min1];
      finished[k].min2 = scaled_q[base.min2];
      finished[k].parity = base.parity ^ read_check_finish.syndrome[k];
    end
  end

  // Hold two layers, one in the read stages and one in write-back
  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_ACC; a++) begin
      if (read_check_update.valid && (read_check_update.acc == 1'(a))) begin
        acc_q[a] <= updated;
      end else if (read_check_finish.valid && (read_check_finish.acc == 1'(a))) begin
        acc_q[a] <= finished;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      check_writeback_word[k] = acc_q[writeback_check_acc[k]][k];
    end
  end

  assign check_writeback_acc_words = acc_q;

endmodule
