// Table check slot-bound definitions

package cq_cfg_slot_pkg;

  import cq_pkg::*;

  localparam int unsigned WALKS = 8;
  localparam int unsigned WALK_W = $clog2(WALKS);
  localparam int unsigned STALL_W = 6;
  localparam int unsigned REACH_W = ((OFFSET_W > COUPLING_W) ? OFFSET_W : COUPLING_W) + 1;

  // A bank that enables the post-processor is bounded by max(A + R, POST_D_LIMIT) + max(B, F),
  // with F = POST_RELEASE_SHIFT_CYCLES, because the next shift waits for the correction walk that
  // the phase-A barrier releases. Where the retired round's fold targets span two processors
  // (the reduced build), phase A finishes on them before d is released, and phase B then waits a
  // drain and a d walk more (R). Elsewhere R is 0.
  localparam int unsigned POST_PHASE_A_WAIT =
      (SPAN >= COUPLING) ? 0 : PROC_DRAIN_LIMIT + POST_D_WALK_CYCLES;

  typedef cq_slot_entry_t [LAYER_MAX-1:0] cq_slot_row_t;

  // A live layer as the memory-3 terms keep it
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [OFFSET_W-1:0] offset;
    logic [LAYER_MAX-1:0] live;
    logic descending;
    logic next_valid;
    logic [ROW_W-1:0] next_row;
    logic [OFFSET_W-1:0] next_offset;
  } cq_layer_ref_t;

  // One position of a walk as the memory-3 terms record it
  typedef struct packed {
    logic valid;
    logic [WALK_W-1:0] walk;
    logic first;
    cq_layer_ref_t layer;
    logic [LAYER_MAX-1:0] depend;
  } cq_slot_layer_t;

  // Read one row of one side
  function automatic cq_slot_row_t table_row_of(input cq_slot_table_t image, input logic side,
                                                input logic [ROW_W-1:0] row);
    cq_slot_row_t result;
    result = '0;
    for (int unsigned s = 0; s < NUM_SIDES; s++) begin
      for (int unsigned r = 0; r < BLOCK_ROWS; r++) begin
        if (side == 1'(s) && row == ROW_W'(r)) begin
          result = image[s][r];
        end
      end
    end
    return result;
  endfunction

  // Two entries of layers at the given offsets read the same word
  // verilator lint_off UNUSEDSIGNAL
  // The valid bits are tested by the callers
  function automatic logic same_word(
      input logic [OFFSET_W-1:0] offset_a, input cq_slot_entry_t entry_a,
      input logic [OFFSET_W-1:0] offset_b, input cq_slot_entry_t entry_b);
    return (REACH_W'(offset_a) + REACH_W'(entry_a.coupling) ==
            REACH_W'(offset_b) + REACH_W'(entry_b.coupling)) &&
        (entry_a.col_block == entry_b.col_block);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Compare the bound with the budget. The post-processor's bound is split into four compares
  // with constants to keep one adder deep: A + B > K - R, A > K - R - F, B > K - D, D + F > K.
  function automatic logic bound_over(input logic post, input logic [SLOT_SUM_W-1:0] largest_a,
                                      input logic [SLOT_SUM_W-1:0] largest_b);
    logic [SLOT_SUM_W-1:0] sum;
    logic sum_over;
    logic phase_a_over;
    logic walk_over;
    logic floor_over;
    sum = largest_a + largest_b;
    if (!post) begin
      return sum > SLOT_SUM_W'(SLOT_BUDGET);
    end
    sum_over = (POST_PHASE_A_WAIT > SLOT_BUDGET) ||
        (sum > SLOT_SUM_W'(SLOT_BUDGET - POST_PHASE_A_WAIT));
    phase_a_over = (POST_PHASE_A_WAIT + POST_RELEASE_SHIFT_CYCLES > SLOT_BUDGET) ||
        (largest_a > SLOT_SUM_W'(SLOT_BUDGET - POST_PHASE_A_WAIT - POST_RELEASE_SHIFT_CYCLES));
    walk_over = (POST_D_LIMIT > SLOT_BUDGET) ||
        (largest_b > SLOT_SUM_W'(SLOT_BUDGET - POST_D_LIMIT));
    floor_over = POST_D_LIMIT + POST_RELEASE_SHIFT_CYCLES > SLOT_BUDGET;
    return sum_over || phase_a_over || walk_over || floor_over;
  endfunction

endpackage
