// Configuration tables

module cq_cfg_tables
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table space
    input  cq_table_req_t  regs_cfg_req,
    output cq_table_rsp_t  cfg_regs_rsp,
    input  logic           regs_cfg_swap_req,
    output cq_cfg_status_t cfg_regs_status,

    // Swap control
    output logic cfg_seq_swap_pending,
    input  logic seq_cfg_swap,

    output cq_cfg_active_t cfg_core_active,

    // Observable rows
    input  cq_obs_row_req_t                 obs_cfg_row_req,
    output logic            [DATA_VARS-1:0] cfg_obs_row
);

  localparam int unsigned RAW_FIELD_W = 4;
  localparam int unsigned OBS_INDEX_W = $clog2(NUM_OBS);
  localparam int unsigned OBS_ADDR_W = 1 + OBS_INDEX_W;
  localparam int unsigned OBS_DEPTH = NUM_SIDES * NUM_OBS;
  localparam int unsigned OBS_WORDS = (DATA_VARS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned SIDE_COUNT_W = $clog2(BLOCK_ROWS * LAYER_MAX + 1);
  localparam int unsigned WALK_ENTRY_W = $clog2(LAYER_MAX);
  localparam int unsigned NORM_RESET = 8;

  // One circulant entry as the window holds it, before range checks
  typedef struct packed {
    logic valid;
    logic [COUPLING_W-1:0] coupling;
    logic [RAW_FIELD_W-1:0] col_block;
    logic [RAW_FIELD_W-1:0] shift;
  } cq_raw_entry_t;

  typedef cq_raw_entry_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0][LAYER_MAX-1:0] cq_raw_table_t;

  // Settings outside the circulant table
  typedef struct packed {
    cq_code_dim_t code_dim;
    logic [NORM_W-1:0] norm;
    logic [COL_BLOCKS-1:0][CLASS_W-1:0] prior_class;
    logic [NUM_SIDES-1:0][PRIOR_CLASSES-1:0][PRIOR_W-1:0] prior_value;
    logic [STRENGTH_ENTRIES-1:0][STRENGTH_W-1:0] strength;
    cq_post_cfg_t post;
  } cq_scalar_bank_t;

  // Soft prior table of one bank, by side and bin
  typedef logic [NUM_SIDES-1:0][SOFT_BINS-1:0][PRIOR_W-1:0] cq_soft_table_t;

  // Entry count of every row, computed by the check
  typedef logic [NUM_SIDES-1:0][BLOCK_ROWS-1:0][COUNT_W-1:0] cq_count_table_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_SLOT,
    CHECK_PENDING
  } cq_check_state_e;

  // Banks
  cq_scalar_bank_t shadow_scalar_q;
  cq_scalar_bank_t active_scalar_q;
  cq_raw_table_t shadow_table_q;
  cq_raw_table_t active_table_q;
  cq_soft_table_t shadow_soft_prior_q;
  cq_soft_table_t active_soft_prior_q;
  cq_count_table_t active_count_q;
  cq_count_table_t check_count_q;
  logic active_obs_bank_q;
  logic active_memory3_q;
  logic shadow_memory3_q;


  // Table access
  logic access_start;
  logic access_write;
  logic access_refused;
  logic rsp_ready_q;
  logic rsp_error_q;
  logic [APB_DATA_W-1:0] rsp_rdata_q;
  logic [APB_DATA_W-1:0] access_rdata;
  logic circ_hit;
  logic circ_used;
  logic circ_side;
  logic [2:0] circ_row;
  logic [3:0] circ_entry;
  cq_raw_entry_t circ_read_entry;
  logic [APB_DATA_W-1:0] circ_rdata;
  logic obs_hit;
  logic obs_used;
  logic [2:0] obs_word;
  logic [OBS_ADDR_W-1:0] obs_apb_addr;
  logic [APB_DATA_W-1:0] obs_shadow_word;
  logic [APB_DATA_W-1:0] obs_window_rdata;
  logic soft_hit;
  logic soft_side;
  logic [SOFT_BIN_W-1:0] soft_bin;
  logic [APB_DATA_W-1:0] soft_rdata;
  cq_raw_entry_t write_entry;
  logic table_write_q;
  logic [APB_ADDR_W-1:2] table_addr_q;
  logic [APB_DATA_W-1:0] table_wdata_q;
  logic write_circ_hit;
  logic [OBS_ADDR_W-1:0] write_obs_addr;
  logic write_obs_used;
  logic write_soft_hit;

  // Validation walk
  cq_check_state_e check_state_q;
  logic check_request_q;
  logic check_start;
  logic check_error_q;
  logic check_refused_q;
  logic check_last;
  logic walk_side_q;
  logic [ROW_W-1:0] walk_row_q;
  logic [WALK_ENTRY_W-1:0] walk_entry_q;
  logic walk_row_end;
  logic walk_side_end;
  cq_raw_entry_t walk_entry;
  logic [SIDE_COUNT_W-1:0] side_count_q;
  logic row_invalid_seen_q;
  logic [COUNT_W-1:0] row_count_q;
  logic [COUNT_W-1:0] row_count_next;
  logic [NUM_MATRICES-1:0][COL_BLOCKS-1:0] row_pair_seen_q;
  logic [NUM_MATRICES-1:0][COL_BLOCKS-1:0] walk_pair;
  logic check_memory3_q;
  logic check_pass;
  logic col_block_bad;
  logic coupling_bad;
  logic pair_repeat;
  logic entry_bad;
  logic swap_now;
  logic walk_refused;
  logic slot_start_q;
  logic slot_done;
  logic slot_over;
  cq_slot_table_t slot_table;

  // Observable arrays
  logic [1:0][OBS_WORDS-1:0][APB_DATA_W-1:0] obs_rdata;
  logic [DATA_VARS-1:0] obs_row_q;
  logic [DATA_VARS-1:0] obs_active_row;

  // Read one shadow entry, zero past the table's rows and entries. The entries are ORed under
  // a one-hot match, so that synthesis builds a tree rather than a chain of selects.
  function automatic cq_raw_entry_t shadow_entry(input logic side, input logic [2:0] row,
                                                 input logic [3:0] entry);
    cq_raw_entry_t result;
    result = '0;
    for (int unsigned s = 0; s < NUM_SIDES; s++) begin
      for (int unsigned r = 0; r < BLOCK_ROWS; r++) begin
        for (int unsigned e = 0; e < LAYER_MAX; e++) begin
          if (side == 1'(s) && row == 3'(r) && entry == 4'(e)) begin
            result = result | shadow_table_q[s][r][e];
          end
        end
      end
    end
    return result;
  endfunction

  // Decode the table address
  assign circ_hit = (regs_cfg_req.addr[APB_ADDR_W-1:10] == REG_CIRC_BASE[APB_ADDR_W-1:10]);
  assign circ_side = regs_cfg_req.addr[9];
  assign circ_row = regs_cfg_req.addr[8:6];
  assign circ_entry = regs_cfg_req.addr[5:2];
  assign circ_used = circ_hit && (circ_row < 3'(BLOCK_ROWS)) && (circ_entry < 4'(LAYER_MAX));

  assign obs_hit = (regs_cfg_req.addr[APB_ADDR_W-1:11] == REG_OBS_BASE[APB_ADDR_W-1:11]);
  assign obs_word = regs_cfg_req.addr[4:2];
  assign obs_apb_addr = {regs_cfg_req.addr[9], regs_cfg_req.addr[5+:OBS_INDEX_W]};
  assign obs_used = obs_hit && !regs_cfg_req.addr[10] && (obs_word < 3'(OBS_WORDS)) &&
      ({1'b0, regs_cfg_req.addr[8:5]} < 5'(NUM_OBS));

  assign soft_hit = (regs_cfg_req.addr[APB_ADDR_W-1:6] == REG_SOFT_BASE[APB_ADDR_W-1:6]);
  assign soft_side = regs_cfg_req.addr[5];
  assign soft_bin = regs_cfg_req.addr[4:2];

  // Start one access per request; table writes fail during a check
  assign access_start = regs_cfg_req.valid && !rsp_ready_q;
  assign access_refused = regs_cfg_req.write && (check_state_q != CHECK_IDLE || check_request_q);
  assign access_write = access_start && regs_cfg_req.write && !access_refused;

  always_comb begin
    circ_read_entry = circ_hit ? shadow_entry(circ_side, circ_row, circ_entry) : '0;
  end

  always_comb begin
    obs_shadow_word = '0;
    for (int unsigned word = 0; word < OBS_WORDS; word++) begin
      if (obs_word == 3'(word)) begin
        obs_shadow_word = obs_shadow_word | obs_rdata[!active_obs_bank_q][word];
      end
    end
  end

  // Form the word of each table window, zero outside it. The windows do not overlap, so the
  // read below ORs them.
  always_comb begin
    circ_rdata = '0;
    if (circ_used) begin
      circ_rdata[3:0] = circ_read_entry.shift;
      circ_rdata[7:4] = circ_read_entry.col_block;
      circ_rdata[9:8] = circ_read_entry.coupling;
      circ_rdata[31]  = circ_read_entry.valid;
    end
    obs_window_rdata = obs_used ? obs_shadow_word : '0;
    soft_rdata = '0;
    if (soft_hit) begin
      soft_rdata[PRIOR_W-1:0] = shadow_soft_prior_q[soft_side][soft_bin];
    end
  end

  // Read the shadow bank
  always_comb begin
    access_rdata = '0;
    unique casez (regs_cfg_req.addr[APB_ADDR_W-1:2])
      REG_CODE_DIM[APB_ADDR_W-1:2]: begin
        access_rdata[2:0]   = shadow_scalar_q.code_dim.block_rows;
        access_rdata[11:8]  = shadow_scalar_q.code_dim.data_blocks;
        access_rdata[18:16] = shadow_scalar_q.code_dim.meas_blocks;
        access_rdata[28:24] = shadow_scalar_q.code_dim.observables;
      end
      REG_NORM[APB_ADDR_W-1:2]: access_rdata[NORM_W-1:0] = shadow_scalar_q.norm;
      REG_PRIOR_CLASS[APB_ADDR_W-1:2]:
      access_rdata[COL_BLOCKS*CLASS_W-1:0] = shadow_scalar_q.prior_class;
      REG_PRIOR_X[APB_ADDR_W-1:2], REG_PRIOR_Z[APB_ADDR_W-1:2]: begin
        for (int unsigned class_index = 0; class_index < PRIOR_CLASSES; class_index++) begin
          access_rdata[8*class_index+:PRIOR_W] =
              shadow_scalar_q.prior_value[regs_cfg_req.addr[2]][class_index];
        end
      end
      REG_STRENGTH_LO[APB_ADDR_W-1:2], REG_STRENGTH_HI[APB_ADDR_W-1:2]: begin
        for (int unsigned index = 0; index < STRENGTH_ENTRIES / 2; index++) begin
          access_rdata[STRENGTH_W*index+:STRENGTH_W] = shadow_scalar_q.strength[{
            regs_cfg_req.addr[2], 3'(index)
          }];
        end
      end
      REG_POST_CFG[APB_ADDR_W-1:2]: begin
        access_rdata[0] = shadow_scalar_q.post.enable;
        for (int unsigned level = 0; level < LEVEL_THRESHOLDS; level++) begin
          access_rdata[8*(level+1)+:LEVEL_THRESHOLD_W] = shadow_scalar_q.post.threshold[level];
        end
      end
      default: access_rdata = circ_rdata | obs_window_rdata | soft_rdata;
    endcase
  end

  // Answer the register block one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= access_start;
      if (access_start) begin
        rsp_error_q <= access_refused;
        rsp_rdata_q <= regs_cfg_req.write ? '0 : access_rdata;
      end
    end
  end

  assign cfg_regs_rsp.ready = rsp_ready_q;
  assign cfg_regs_rsp.error = rsp_error_q;
  assign cfg_regs_rsp.rdata = rsp_rdata_q;

  // Land accepted writes one cycle later, because the decode fans out to every table flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_q <= 1'b0;
      table_addr_q  <= '0;
      table_wdata_q <= '0;
    end else begin
      table_write_q <= access_write;
      if (access_write) begin
        table_addr_q  <= regs_cfg_req.addr[APB_ADDR_W-1:2];
        table_wdata_q <= regs_cfg_req.wdata;
      end
    end
  end

  assign write_circ_hit = (table_addr_q[APB_ADDR_W-1:10] == REG_CIRC_BASE[APB_ADDR_W-1:10]);
  assign write_obs_addr = {table_addr_q[9], table_addr_q[5+:OBS_INDEX_W]};
  assign write_obs_used = (table_addr_q[APB_ADDR_W-1:11] == REG_OBS_BASE[APB_ADDR_W-1:11]) &&
      !table_addr_q[10] && ({1'b0, table_addr_q[8:5]} < 5'(NUM_OBS));
  assign write_soft_hit = (table_addr_q[APB_ADDR_W-1:6] == REG_SOFT_BASE[APB_ADDR_W-1:6]);

  // Unpack a written circulant word
  always_comb begin
    write_entry.shift = table_wdata_q[3:0];
    write_entry.col_block = table_wdata_q[7:4];
    write_entry.coupling = table_wdata_q[9:8];
    write_entry.valid = table_wdata_q[31];
  end

  assign swap_now = seq_cfg_swap && (check_state_q == CHECK_PENDING);

  // Write the shadow bank, or exchange the banks at a swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_scalar_q <= '0;
      shadow_scalar_q.norm <= NORM_W'(NORM_RESET);
      active_scalar_q <= '0;
      active_scalar_q.norm <= NORM_W'(NORM_RESET);
      shadow_table_q <= '0;
      active_table_q <= '0;
      shadow_soft_prior_q <= '0;
      active_soft_prior_q <= '0;
      active_count_q <= '0;
      active_obs_bank_q <= 1'b0;
    end else if (swap_now) begin
      shadow_scalar_q <= active_scalar_q;
      active_scalar_q <= shadow_scalar_q;
      shadow_table_q <= active_table_q;
      active_table_q <= shadow_table_q;
      shadow_soft_prior_q <= active_soft_prior_q;
      active_soft_prior_q <= shadow_soft_prior_q;
      active_count_q <= check_count_q;
      active_obs_bank_q <= !active_obs_bank_q;
    end else if (table_write_q) begin
      unique casez (table_addr_q[APB_ADDR_W-1:2])
        REG_CODE_DIM[APB_ADDR_W-1:2]: begin
          shadow_scalar_q.code_dim.block_rows  <= table_wdata_q[2:0];
          shadow_scalar_q.code_dim.data_blocks <= table_wdata_q[11:8];
          shadow_scalar_q.code_dim.meas_blocks <= table_wdata_q[18:16];
          shadow_scalar_q.code_dim.observables <= table_wdata_q[28:24];
        end
        REG_NORM[APB_ADDR_W-1:2]: shadow_scalar_q.norm <= table_wdata_q[NORM_W-1:0];
        REG_PRIOR_CLASS[APB_ADDR_W-1:2]:
        shadow_scalar_q.prior_class <= table_wdata_q[COL_BLOCKS*CLASS_W-1:0];
        REG_PRIOR_X[APB_ADDR_W-1:2], REG_PRIOR_Z[APB_ADDR_W-1:2]: begin
          for (int unsigned class_index = 0; class_index < PRIOR_CLASSES; class_index++) begin
            shadow_scalar_q.prior_value[table_addr_q[2]][class_index] <=
                table_wdata_q[8*class_index+:PRIOR_W];
          end
        end
        REG_STRENGTH_LO[APB_ADDR_W-1:2], REG_STRENGTH_HI[APB_ADDR_W-1:2]: begin
          for (int unsigned index = 0; index < STRENGTH_ENTRIES / 2; index++) begin
            shadow_scalar_q.strength[{
              table_addr_q[2], 3'(index)
            }] <= table_wdata_q[STRENGTH_W*index+:STRENGTH_W];
          end
        end
        REG_POST_CFG[APB_ADDR_W-1:2]: begin
          shadow_scalar_q.post.enable <= table_wdata_q[0];
          for (int unsigned level = 0; level < LEVEL_THRESHOLDS; level++) begin
            shadow_scalar_q.post.threshold[level] <= table_wdata_q[8*(level+1)+:LEVEL_THRESHOLD_W];
          end
        end
        default: begin
          for (int unsigned row = 0; row < BLOCK_ROWS; row++) begin
            for (int unsigned entry = 0; entry < LAYER_MAX; entry++) begin
              if (write_circ_hit && (table_addr_q[8:6] == 3'(row)) &&
                  (table_addr_q[5:2] == 4'(entry))) begin
                shadow_table_q[table_addr_q[9]][row][entry] <= write_entry;
              end
            end
          end
          if (write_soft_hit) begin
            shadow_soft_prior_q[table_addr_q[5]][table_addr_q[4:2]] <= table_wdata_q[PRIOR_W-1:0];
          end
        end
      endcase
    end
  end

  // Keep each bank's memory-3 flag as its last passing check found it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_memory3_q <= 1'b0;
      shadow_memory3_q <= 1'b0;
    end else if (swap_now) begin
      active_memory3_q <= shadow_memory3_q;
      shadow_memory3_q <= active_memory3_q;
    end else if (check_pass) begin
      shadow_memory3_q <= check_memory3_q;
    end
  end

  // Observable arrays, one per bank and 32-bit word
  for (genvar bank = 0; bank < 2; bank++) begin : g_obs_bank
    logic bank_active;

    assign bank_active = (active_obs_bank_q == 1'(bank));

    for (genvar word = 0; word < OBS_WORDS; word++) begin : g_word
      localparam int unsigned WORD_W = ((DATA_VARS - APB_DATA_W * word) < APB_DATA_W) ?
          (DATA_VARS - APB_DATA_W * word) : APB_DATA_W;

      logic we;
      logic [OBS_ADDR_W-1:0] raddr;
      logic [WORD_W-1:0] rdata;
      logic [OBS_DEPTH-1:0] written_q;

      assign we = table_write_q && write_obs_used && !bank_active &&
          (table_addr_q[4:2] == 3'(word));
      assign raddr = bank_active ? {obs_cfg_row_req.side, obs_cfg_row_req.index} : obs_apb_addr;

      // Read unwritten words as zero, because the arrays have no reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q <= '0;
        end else if (we) begin
          written_q[write_obs_addr] <= 1'b1;
        end
      end

      cq_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(OBS_DEPTH)
      ) u_obs_ram (
          .clk  (clk),
          .we   (we),
          .waddr(write_obs_addr),
          .wdata(table_wdata_q[WORD_W-1:0]),
          .raddr(raddr),
          .rdata(rdata)
      );

      assign obs_rdata[bank][word] = written_q[raddr] ? APB_DATA_W'(rdata) : '0;
    end
  end

  // Return the active row the cycle after the request
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_VARS; bit_index++) begin
      obs_active_row[bit_index] =
          obs_rdata[active_obs_bank_q][bit_index/APB_DATA_W][bit_index%APB_DATA_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_row_q <= '0;
    end else if (obs_cfg_row_req.valid) begin
      obs_row_q <= obs_active_row;
    end
  end

  assign cfg_obs_row = obs_row_q;

  // Check one circulant entry per cycle
  always_comb begin
    walk_entry = shadow_entry(walk_side_q, 3'(walk_row_q), 4'(walk_entry_q));
  end
  assign walk_row_end = (walk_entry_q == WALK_ENTRY_W'(LAYER_MAX - 1));
  assign walk_side_end = walk_row_end && (walk_row_q == ROW_W'(BLOCK_ROWS - 1));
  assign check_last = walk_side_end && walk_side_q;

  always_comb begin
    col_block_bad = 1'b0;
    if ({1'b0, walk_entry.col_block} >= 5'(COL_BLOCKS)) begin
      col_block_bad = 1'b1;
    end else if ({1'b0, walk_entry.col_block} < 5'(DATA_BLOCKS)) begin
      col_block_bad = (walk_entry.col_block >= shadow_scalar_q.code_dim.data_blocks);
    end else begin
      col_block_bad = ({1'b0, walk_entry.col_block} - 5'(DATA_BLOCKS)) >=
          {2'b0, shadow_scalar_q.code_dim.meas_blocks};
    end
  end

  always_comb begin
    for (int unsigned coupling = 0; coupling < NUM_MATRICES; coupling++) begin
      for (int unsigned block = 0; block < COL_BLOCKS; block++) begin
        walk_pair[coupling][block] = (walk_entry.coupling == COUPLING_W'(coupling)) &&
            (walk_entry.col_block == RAW_FIELD_W'(block));
      end
    end
  end

  assign pair_repeat = |(walk_pair & row_pair_seen_q);

  assign row_count_next = row_count_q + COUNT_W'(walk_entry.valid);

  // Refuse couplings past the memory only when the field can hold one
  if (COUPLING < (1 << COUPLING_W) - 1) begin : g_coupling_range
    assign coupling_bad = (walk_entry.coupling > COUPLING_W'(COUPLING));
  end else begin : g_coupling_full
    assign coupling_bad = 1'b0;
  end

  assign entry_bad = walk_entry.valid && (row_invalid_seen_q ||
      coupling_bad || col_block_bad ||
      ({1'b0, walk_entry.shift} >= 5'(CIRC)) || pair_repeat ||
      (side_count_q >= SIDE_COUNT_W'(SIDE_CIRC_MAX)));

  assign walk_refused = (check_state_q == CHECK_WALK) && check_last && (check_error_q || entry_bad);

  // Bound the slot time once the entries pass, from the shadow bank, which no write changes
  // while the check runs
  always_comb begin
    for (int unsigned side = 0; side < NUM_SIDES; side++) begin
      for (int unsigned row = 0; row < BLOCK_ROWS; row++) begin
        for (int unsigned entry = 0; entry < LAYER_MAX; entry++) begin
          slot_table[side][row][entry].valid = shadow_table_q[side][row][entry].valid;
          slot_table[side][row][entry].coupling = shadow_table_q[side][row][entry].coupling;
          slot_table[side][row][entry].col_block =
              shadow_table_q[side][row][entry].col_block[CB_W-1:0];
        end
      end
    end
  end

  cq_cfg_slot_check u_slot_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_slot_table  (slot_table),
      .cfg_slot_memory3(check_memory3_q),
      .cfg_slot_post   (shadow_scalar_q.post.enable),
      .cfg_slot_start  (slot_start_q),
      .slot_cfg_done   (slot_done),
      .slot_cfg_over   (slot_over)
  );

  // Register the request first, because the walk start fans out to every accumulator
  assign check_start = check_request_q && (check_state_q == CHECK_IDLE);

  // Walk the shadow bank after a swap request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= CHECK_IDLE;
      check_request_q <= 1'b0;
      check_error_q <= 1'b0;
      walk_side_q <= 1'b0;
      walk_row_q <= '0;
      walk_entry_q <= '0;
      side_count_q <= '0;
      row_invalid_seen_q <= 1'b0;
      row_count_q <= '0;
      row_pair_seen_q <= '0;
      check_memory3_q <= 1'b0;
      check_count_q <= '0;
      slot_start_q <= 1'b0;
    end else begin
      slot_start_q <= (check_state_q == CHECK_WALK) && check_last && !walk_refused;
      check_request_q <= (regs_cfg_swap_req && (check_state_q == CHECK_IDLE)) ||
          (check_request_q && !check_start);
      unique case (check_state_q)
        CHECK_IDLE: begin
          if (check_start) begin
            check_state_q <= CHECK_WALK;
            check_error_q <= 1'b0;
            walk_side_q <= 1'b0;
            walk_row_q <= '0;
            walk_entry_q <= '0;
            side_count_q <= '0;
            row_invalid_seen_q <= 1'b0;
            row_count_q <= '0;
            row_pair_seen_q <= '0;
            check_memory3_q <= 1'b0;
          end
        end
        CHECK_WALK: begin
          check_error_q <= check_error_q || entry_bad;
          if (walk_entry.valid) begin
            side_count_q <= side_count_q + SIDE_COUNT_W'(1);
            if (walk_entry.coupling == COUPLING_W'(COUPLING)) begin
              check_memory3_q <= 1'b1;
            end
            row_pair_seen_q <= row_pair_seen_q | walk_pair;
          end else begin
            row_invalid_seen_q <= 1'b1;
          end
          row_count_q  <= row_count_next;
          walk_entry_q <= walk_entry_q + WALK_ENTRY_W'(1);
          if (walk_row_end) begin
            check_count_q[walk_side_q][walk_row_q] <= row_count_next;
            walk_entry_q <= '0;
            walk_row_q <= walk_row_q + ROW_W'(1);
            row_invalid_seen_q <= 1'b0;
            row_count_q <= '0;
            row_pair_seen_q <= '0;
          end
          if (walk_side_end) begin
            walk_row_q   <= '0;
            walk_side_q  <= 1'b1;
            side_count_q <= '0;
          end
          if (check_last) begin
            check_state_q <= walk_refused ? CHECK_IDLE : CHECK_SLOT;
          end
        end
        CHECK_SLOT: begin
          if (slot_done) begin
            check_state_q <= slot_over ? CHECK_IDLE : CHECK_PENDING;
          end
        end
        CHECK_PENDING: begin
          if (swap_now) begin
            check_state_q <= CHECK_IDLE;
          end
        end
        default: check_state_q <= CHECK_IDLE;
      endcase
    end
  end

  assign check_pass = (check_state_q == CHECK_SLOT) && slot_done && !slot_over;

  // Report the check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_refused_q <= 1'b0;
    end else begin
      check_refused_q <= walk_refused || ((check_state_q == CHECK_SLOT) && slot_done && slot_over);
    end
  end

  assign cfg_regs_status.refused = check_refused_q;
  assign cfg_regs_status.swap_pending = (check_state_q == CHECK_PENDING);
  assign cfg_regs_status.check_busy = (check_state_q == CHECK_WALK) ||
      (check_state_q == CHECK_SLOT) || check_request_q;
  assign cfg_seq_swap_pending = (check_state_q == CHECK_PENDING);
  assign cfg_regs_status.active_memory3 = active_memory3_q;
  assign cfg_regs_status.shadow_memory3 = shadow_memory3_q;
  assign cfg_regs_status.active_post = active_scalar_q.post.enable;

  // Present the active bank
  always_comb begin
    cfg_core_active.code_dim = active_scalar_q.code_dim;
    cfg_core_active.norm = active_scalar_q.norm;
    cfg_core_active.strength = active_scalar_q.strength;
    cfg_core_active.prior_class = active_scalar_q.prior_class;
    cfg_core_active.prior_value = active_scalar_q.prior_value;
    cfg_core_active.soft_prior = active_soft_prior_q;
    cfg_core_active.memory3 = active_memory3_q;
    cfg_core_active.post = active_scalar_q.post;
    for (int unsigned side = 0; side < NUM_SIDES; side++) begin
      for (int unsigned row = 0; row < BLOCK_ROWS; row++) begin
        cfg_core_active.row[side][row].count = active_count_q[side][row];
        for (int unsigned entry = 0; entry < LAYER_MAX; entry++) begin
          cfg_core_active.row[side][row].entry[entry].valid =
              active_table_q[side][row][entry].valid;
          cfg_core_active.row[side][row].entry[entry].coupling =
              active_table_q[side][row][entry].coupling;
          cfg_core_active.row[side][row].entry[entry].col_block =
              active_table_q[side][row][entry].col_block[CB_W-1:0];
          cfg_core_active.row[side][row].entry[entry].shift =
              active_table_q[side][row][entry].shift[SHIFT_W-1:0];
        end
      end
    end
  end

endmodule
