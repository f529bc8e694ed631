// Code table image

class cq_code_table;
  string name;
  bit [31:0] scalar[7];
  bit [31:0] circ_word[NUM_SIDES][BLOCK_ROWS][LAYER_MAX];
  bit [31:0] obs_word[NUM_SIDES][NUM_OBS][5];
  bit [31:0] soft_word[NUM_SIDES][SOFT_BINS];
  bit has_soft = 0;
  bit [31:0] post_word = 0;
  bit has_post = 0;

  localparam bit [15:0] ScalarAddr[7] = '{
      REG_CODE_DIM,
      REG_NORM,
      REG_PRIOR_CLASS,
      REG_PRIOR_X,
      REG_PRIOR_Z,
      REG_STRENGTH_LO,
      REG_STRENGTH_HI
  };

  function new(string name = "");
    this.name = name;
    clear();
  endfunction

  function void clear();
    foreach (scalar[i]) scalar[i] = 0;
    scalar[1] = 8;
    foreach (circ_word[s, b, j]) circ_word[s][b][j] = 0;
    foreach (obs_word[s, o, w]) obs_word[s][o][w] = 0;
    foreach (soft_word[s, n]) soft_word[s][n] = 0;
    has_soft = 0;
    post_word = 0;
    has_post = 0;
  endfunction

  function cq_code_table copy(string new_name);
    cq_code_table result = new(new_name);
    result.scalar = scalar;
    result.circ_word = circ_word;
    result.obs_word = obs_word;
    result.soft_word = soft_word;
    result.has_soft = has_soft;
    result.post_word = post_word;
    result.has_post = has_post;
    return result;
  endfunction

  // Apply one register write to the image
  function bit put(bit [15:0] addr, bit [31:0] data);
    int unsigned word;
    foreach (ScalarAddr[i]) begin
      if (addr == ScalarAddr[i]) begin
        scalar[i] = data;
        return 1;
      end
    end
    if (addr == REG_POST_CFG) begin
      set_post(data);
      return 1;
    end
    if (addr >= REG_CIRC_BASE && addr < REG_OBS_BASE) begin
      int unsigned side, row, position;
      word = (addr - REG_CIRC_BASE) >> 2;
      side = word / 128;
      row = (word / 16) % 8;
      position = word % 16;
      if (side < NUM_SIDES && row < BLOCK_ROWS && position < LAYER_MAX) begin
        circ_word[side][row][position] = data;
      end
      return 1;
    end
    if (addr >= REG_SOFT_BASE && addr <= 16'h0FFC) begin
      word = (addr - REG_SOFT_BASE) >> 2;
      if (word < NUM_SIDES * SOFT_BINS) begin
        soft_word[word/SOFT_BINS][word%SOFT_BINS] = data & 32'h3F;
        has_soft = 1;
      end
      return 1;
    end
    if (addr >= REG_OBS_BASE && addr < REG_SOFT_BASE) begin
      int unsigned side, obs, index;
      word = (addr - REG_OBS_BASE) >> 2;
      side = word / 128;
      obs = (word / 8) % 16;
      index = word % 8;
      if (side < NUM_SIDES && obs < NUM_OBS && index < 5) obs_word[side][obs][index] = data;
      return 1;
    end
    return 0;
  endfunction

  // Load an image from a file of "AAAA DDDDDDDD" lines
  function bit load(string path);
    int    handle;
    string line;
    bit [15:0] addr;
    bit [31:0] data;
    int    count = 0;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("[tb] ERROR cannot open code file %s", path);
      return 0;
    end
    name = path;
    clear();
    while (!$feof(handle)) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() < 4 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h %h", addr, data) != 2) continue;
      if (!put(addr, data)) begin
        $display("[tb] ERROR %s: address %h is not a table address", path, addr);
        $fclose(handle);
        return 0;
      end
      count++;
    end
    $fclose(handle);
    $display("[tb] loaded %0d table writes from %s", count, path);
    return 1;
  endfunction

  // List every word of the image as register writes
  function void writes(ref bit [15:0] addrs[$], ref bit [31:0] datas[$]);
    addrs.delete();
    datas.delete();
    foreach (scalar[i]) begin
      addrs.push_back(ScalarAddr[i]);
      datas.push_back(scalar[i]);
    end
    foreach (circ_word[s, b, j]) begin
      addrs.push_back(circ_addr(s, b, j));
      datas.push_back(circ_word[s][b][j]);
    end
    foreach (obs_word[s, o, w]) begin
      addrs.push_back(16'(REG_OBS_BASE + 4 * ((s * 16 + o) * 8 + w)));
      datas.push_back(obs_word[s][o][w]);
    end

    // Leave POST_CFG and the soft prior window alone in a table that never set them
    if (has_post) begin
      addrs.push_back(REG_POST_CFG);
      datas.push_back(post_word);
    end
    if (has_soft) begin
      foreach (soft_word[s, n]) begin
        addrs.push_back(soft_addr(s, n));
        datas.push_back(soft_word[s][n]);
      end
    end
  endfunction

  // POST_CFG as the register holds it, reserved bits cleared
  function void set_post(bit [31:0] value);
    post_word = value & 32'h3F3F_3F01;
    has_post = 1;
  endfunction

  function bit post_enabled();
    return has_post && post_word[0];
  endfunction

  // H0 column of one variable
  function bit [CHECKS-1:0] h0_column(int side, int unsigned variable);
    bit [VARS-1:0] one = '0;
    one[variable] = 1'b1;
    return apply(side, 0, one);
  endfunction

  // Drop the H0 data entries of one row, so that only measurement variables explain its checks
  function void drop_h0_data(int side, int row);
    bit drop[LAYER_MAX];
    for (int e = 0; e < LAYER_MAX; e++) begin
      drop[e] = entry_valid(side, row, e) && entry_coupling(side, row, e) == 0 && entry_block(side, row, e) < DATA_BLOCKS;
    end
    drop_entries(side, row, drop);
  endfunction

  // Move one side's H1 entries to H3, or to H2 where the row already has that H3 entry
  function void h1_to_late(int side);
    for (int b = 0; b < BLOCK_ROWS; b++) begin
      bit drop[LAYER_MAX];
      for (int e = 0; e < LAYER_MAX; e++) begin
        drop[e] = 0;
        if (!entry_valid(side, b, e) || entry_coupling(side, b, e) != 1) continue;
        if (!row_has(side, b, 3, entry_block(side, b, e))) circ_word[side][b][e][9:8] = 2'd3;
        else if (!row_has(side, b, 2, entry_block(side, b, e))) circ_word[side][b][e][9:8] = 2'd2;
        else drop[e] = 1;
      end
      drop_entries(side, b, drop);
    end
  endfunction

  function bit row_has(int side, int row, int unsigned coupling, int unsigned block);
    for (int e = 0; e < LAYER_MAX; e++) begin
      if (entry_valid(side, row, e) && entry_coupling(side, row, e) == coupling && entry_block(side, row, e) == block) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function int unsigned count_coupling(int side, int unsigned coupling);
    int unsigned total = 0;
    for (int b = 0; b < BLOCK_ROWS; b++) begin
      for (int e = 0; e < LAYER_MAX; e++) total += entry_valid(side, b, e) && entry_coupling(side, b, e) == coupling;
    end
    return total;
  endfunction

  static function bit [15:0] soft_addr(int side, int bin);
    return 16'(REG_SOFT_BASE + 4 * (side * SOFT_BINS + bin));
  endfunction

  // Soft prior of a bin, as the table holds it
  function int soft_prior(int side, int bin);
    return $signed(soft_word[side][bin][PRIOR_W-1:0]);
  endfunction

  function void set_soft_prior(int side, int bin, int value);
    soft_word[side][bin] = 32'(value) & 32'h3F;
    has_soft = 1;
  endfunction

  // Soft priors that grow with the bin, different per side
  function void soft_ramp(int low, int step);
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int n = 0; n < SOFT_BINS; n++) set_soft_prior(s, n, low + s + step * n);
    end
  endfunction

  // Soft priors drawn from -31 to 31, so that low bins can favour a fault
  function void soft_random();
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int n = 0; n < SOFT_BINS; n++) set_soft_prior(s, n, $signed($urandom_range(62)) - 31);
    end
  endfunction

  function string soft_text();
    string text = "";
    for (int s = 0; s < NUM_SIDES; s++) begin
      text = {text, (s == SIDE_X) ? "X" : " Z"};
      for (int n = 0; n < SOFT_BINS; n++) text = {text, $sformatf(" %0d", soft_prior(s, n))};
    end
    return text;
  endfunction

  static function bit [15:0] circ_addr(int side, int row, int position);
    return 16'(REG_CIRC_BASE + 4 * ((side * 8 + row) * 16 + position));
  endfunction

  // Entry fields
  function bit entry_valid(int s, int b, int j);
    return circ_word[s][b][j][31];
  endfunction

  function int unsigned entry_coupling(int s, int b, int j);
    return circ_word[s][b][j][9:8];
  endfunction

  function int unsigned entry_block(int s, int b, int j);
    return circ_word[s][b][j][7:4];
  endfunction

  function int unsigned entry_shift(int s, int b, int j);
    return circ_word[s][b][j][3:0];
  endfunction

  // Syndrome contribution of faults through one coupling matrix
  function bit [CHECKS-1:0] apply(int side, int coupling, bit [VARS-1:0] faults);
    bit [CHECKS-1:0] result = '0;
    for (int b = 0; b < BLOCK_ROWS; b++) begin
      for (int j = 0; j < LAYER_MAX; j++) begin
        if (!entry_valid(side, b, j) || entry_coupling(side, b, j) != coupling) continue;
        for (int t = 0; t < CIRC; t++) begin
          result[b*CIRC+t] ^= faults[entry_block(side, b, j)*CIRC+(t+entry_shift(side, b, j))%CIRC];
        end
      end
    end
    return result;
  endfunction

  // Observable flips of data faults
  function bit [NUM_OBS-1:0] observe(int side, bit [VARS-1:0] faults);
    bit [NUM_OBS-1:0] result = '0;
    for (int o = 0; o < NUM_OBS; o++) begin
      bit [159:0] row;
      for (int w = 0; w < 5; w++) row[32*w+:32] = obs_word[side][o][w];
      result[o] = ^(row[DATA_VARS-1:0] & faults[DATA_VARS-1:0]);
    end
    return result;
  endfunction

  // True when a zero syndrome must decode to no fault
  function bit zero_safe();
    for (int n = 0; n < 4; n++) begin
      if ($signed(scalar[3][8*n+:6]) <= 0 && class_used(n)) return 0;
      if ($signed(scalar[4][8*n+:6]) <= 0 && class_used(n)) return 0;
    end
    for (int n = 0; n < 8; n++) begin
      if ($signed(scalar[5][4*n+:4]) < 0 || $signed(scalar[6][4*n+:4]) < 0) return 0;
    end
    if (has_soft) foreach (soft_word[s, n]) if (soft_prior(s, n) <= 0) return 0;
    return 1;
  endfunction

  function bit class_used(int n);
    for (int c = 0; c < COL_BLOCKS; c++) if (scalar[2][2*c+:2] == n) return 1;
    return 0;
  endfunction

  // Reverse the issue order of every row
  // Entries with the highest coupling index are read first and written back last, so
  // consecutive layers of a processor meet on shared columns as early as possible.
  function void worst_order();
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int b = 0; b < BLOCK_ROWS; b++) begin
        bit [31:0] valid_entries[$];
        for (int e = 0; e < LAYER_MAX; e++) begin
          if (circ_word[s][b][e][31]) valid_entries.push_back(circ_word[s][b][e]);
        end
        valid_entries.rsort() with ({item[9:8], item[7:4]});
        set_row(s, b, valid_entries);
      end
    end
  endfunction

  // Remove entries from a row and close the gaps, keeping the issue order
  function void drop_entries(int side, int row, bit drop[LAYER_MAX]);
    bit [31:0] kept[$];
    for (int e = 0; e < LAYER_MAX; e++) begin
      if (circ_word[side][row][e][31] && !drop[e]) kept.push_back(circ_word[side][row][e]);
    end
    set_row(side, row, kept);
  endfunction

  // Write a row's entries in issue order and clear the places after them
  function void set_row(int side, int row, bit [31:0] entries[$]);
    for (int e = 0; e < LAYER_MAX; e++) begin
      if (e < entries.size()) circ_word[side][row][e] = entries[e];
      else circ_word[side][row][e] = 0;
    end
  endfunction

  // Keep one entry in block row 0, so that every phase starts with a short layer
  function void short_first_layer();
    for (int s = 0; s < NUM_SIDES; s++) begin
      bit drop[LAYER_MAX];
      for (int e = 0; e < LAYER_MAX; e++) drop[e] = (e != 0);
      drop_entries(s, 0, drop);
    end
  endfunction

  // Take a data column block out of H0, so that its round reads it first through H1 or H2
  function void drop_h0_block(int unsigned block);
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int b = 0; b < BLOCK_ROWS; b++) begin
        bit drop[LAYER_MAX];
        for (int e = 0; e < LAYER_MAX; e++) begin
          drop[e] = circ_word[s][b][e][31] && circ_word[s][b][e][9:8] == 0 && circ_word[s][b][e][7:4] == block;
        end
        drop_entries(s, b, drop);
      end
    end
  endfunction

  // Move every shift by an offset, which gives another table of the same shape
  function void offset_shifts(int unsigned offset);
    foreach (circ_word[s, b, j]) begin
      if (circ_word[s][b][j][31]) circ_word[s][b][j][3:0] = 4'((circ_word[s][b][j][3:0] + offset) % CIRC);
    end
  endfunction

  // Move the shifts of the measurement entries only, so that a measurement's check and its
  // variable take different indices
  function void offset_measurement_shifts(int unsigned offset);
    foreach (circ_word[s, b, j]) begin
      if (circ_word[s][b][j][31] && circ_word[s][b][j][7:4] >= DATA_BLOCKS) begin
        circ_word[s][b][j][3:0] = 4'((circ_word[s][b][j][3:0] + offset) % CIRC);
      end
    end
  endfunction

  // A table with an H3 entry is a memory-3 bank
  function bit memory3();
    foreach (circ_word[s, b, j]) if (circ_word[s][b][j][31] && circ_word[s][b][j][9:8] == 2'd3) return 1;
    return 0;
  endfunction

  function int unsigned count_entries(int side);
    int unsigned total = 0;
    foreach (circ_word[s, b, j]) if (s == side && circ_word[s][b][j][31]) total++;
    return total;
  endfunction
endclass
