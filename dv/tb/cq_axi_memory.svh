// Record ring memory on the write bus

class cq_axi_memory;
  virtual cq_axi_if vif;
  cq_env env;
  int unsigned ready_percent = 70;
  int unsigned response_delay = 24;
  bit [39:0] ring_base = 40'h00_8000_0000;
  int unsigned ring_log2 = 12;
  bit [AXI_DATA_W-1:0] memory[bit [39:0]];
  bit [39:0] burst_addr[$];
  int unsigned burst_len[$];
  bit [3:0] burst_id[$];
  bit [AXI_DATA_W-1:0] data_beats[$];
  bit data_lasts[$];
  bit [3:0] response_id[$];
  longint response_due[$];
  int unsigned bursts = 0;
  int unsigned records = 0;
  int unsigned next_index = 0;
  bit response_taken = 0;

  function new(virtual cq_axi_if vif, cq_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  function void reset_state();
    burst_addr.delete();
    burst_len.delete();
    burst_id.delete();
    data_beats.delete();
    data_lasts.delete();
    response_id.delete();
    response_due.delete();
    next_index = 0;
    response_taken = vif.bvalid;
  endfunction

  // Drive the ready and response signals
  task drive();
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
    forever begin
      @(negedge vif.clk);
      vif.awready = ($urandom_range(99) < ready_percent);
      vif.wready = ($urandom_range(99) < ready_percent);
      if (response_taken) begin
        vif.bvalid = 0;
        response_taken = 0;
      end
      if (!vif.bvalid && response_id.size() != 0 && env.cycle >= response_due[0]) begin
        vif.bvalid = 1;
        vif.bid = response_id[0];
        vif.bresp = 2'b00;
      end
    end
  endtask

  // Take bursts and responses, and check them
  task watch();
    forever begin
      @(posedge vif.clk);
      if (!env.probe.rst_n) begin
        reset_state();
        continue;
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        if (vif.awsize !== 3'd3 || vif.awburst !== 2'b01 || vif.awlen > 15) begin
          env.fail($sformatf("AXI burst of size %0d, type %0d, length %0d", vif.awsize, vif.awburst,
                             vif.awlen + 1));
        end
        if ((vif.awaddr & 40'hFFF) + (vif.awlen + 1) * 8 > 4096) begin
          env.fail($sformatf("AXI burst at %h crosses a 4 KiB boundary", vif.awaddr));
        end
        burst_addr.push_back(vif.awaddr);
        burst_len.push_back(vif.awlen + 1);
        burst_id.push_back(vif.awid);
        env.progress();
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (vif.wstrb !== 8'hFF) env.fail("AXI write with partial strobes");
        data_beats.push_back(vif.wdata);
        data_lasts.push_back(vif.wlast);
        env.progress();
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        void'(response_id.pop_front());
        void'(response_due.pop_front());
        response_taken = 1;
        env.progress();
      end
      complete_bursts();
    end
  endtask

  // Store every burst whose beats have all arrived
  function void complete_bursts();
    while (burst_addr.size() != 0 && data_beats.size() >= burst_len[0]) begin
      bit [39:0] addr = burst_addr.pop_front();
      int unsigned len = burst_len.pop_front();
      bit [3:0] id = burst_id.pop_front();
      for (int i = 0; i < len; i++) begin
        bit [AXI_DATA_W-1:0] beat = data_beats.pop_front();
        bit last = data_lasts.pop_front();
        if (last != (i == len - 1)) env.fail($sformatf("AXI wlast wrong on beat %0d of %0d", i, len));
        memory[addr+8*i] = beat;
      end
      if (len % RECORD_BEATS != 0) env.fail($sformatf("AXI burst of %0d beats is not whole records", len));
      for (int r = 0; r < len / RECORD_BEATS; r++) begin
        cq_record_t record;
        bit [39:0] expected_addr = ring_base + 32 * ((next_index) % (1 << ring_log2));
        if (addr + 32 * r != expected_addr) begin
          env.fail($sformatf("record written at %h, expected %h", addr + 32 * r, expected_addr));
        end
        for (int w = 0; w < RECORD_BEATS; w++) record[AXI_DATA_W*w+:AXI_DATA_W] = memory[addr+32*r+8*w];
        env.on_ring_record(record);
        next_index++;
        records++;
      end
      bursts++;
      response_id.push_back(id);
      response_due.push_back(env.cycle + $urandom_range(response_delay));
    end
  endfunction
endclass
