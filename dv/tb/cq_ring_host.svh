// Host that reads the record ring

class cq_ring_host;
  cq_env env;
  cq_axi_memory memory;
  bit enabled = 1;
  int unsigned period = 2000;
  int unsigned period_min = 0;
  int unsigned most_per_read = 0;
  int unsigned polls = 0;
  int unsigned records_read = 0;
  longint largest_unread = 0;
  bit busy = 0;
  bit write_unchanged = 0;

  function new(cq_env env, cq_axi_memory memory);
    this.env = env;
    this.memory = memory;
  endfunction

  task run();
    forever begin
      if (period_min != 0 && period_min < period) repeat ($urandom_range(period, period_min)) @(posedge env.probe.clk);
      else repeat (period) @(posedge env.probe.clk);
      if (!enabled || !env.host_enabled || !env.probe.rst_n || env.apb.locked || memory.ring_log2 < RING_SIZE_MIN) continue;
      poll();
    end
  endtask

  // Read RING_TAIL, check and take the records up to it, and hand the room back
  task poll();
    if (busy) return;
    busy = 1;
    read_ring();
    busy = 0;
  endtask

  task read_ring();
    bit [31:0] tail_value;
    longint tail_seen = -1;
    int unsigned first_history;
    longint available;
    longint take;
    polls++;
    first_history = (memory.tail_history.size() > 2) ? memory.tail_history.size() - 3 : 0;
    env.read(REG_RING_TAIL, tail_value);
    if (!env.probe.rst_n) return;

    // The value must be one that the tail held during the read
    for (int i = first_history; i < memory.tail_history.size(); i++) begin
      if ((memory.tail_history[i] % memory.ring_records()) == longint'(tail_value)) tail_seen = memory.tail_history[i];
    end
    if (tail_seen < 0) begin
      env.fail($sformatf("RING_TAIL reads %0d, the written records end at ring index %0d", tail_value,
                         memory.tail_count % memory.ring_records()));
      return;
    end
    available = tail_seen - memory.head_count;
    if (available > largest_unread) largest_unread = available;
    take = available;
    if (most_per_read != 0 && take > longint'(most_per_read)) take = most_per_read;
    if (take <= 0) begin
      if (write_unchanged) env.write(REG_RING_HEAD, 32'(memory.head_count % memory.ring_records()));
      return;
    end

    // Every record up to the tail must have been written and answered OKAY
    for (longint index = memory.head_count; index < memory.head_count + take; index++) begin
      longint slot = index % memory.ring_records();
      cq_record_t record;
      if (!memory.written_index.exists(slot) || memory.written_index[slot] != index) begin
        env.fail($sformatf("ring index %0d lies below RING_TAIL but was never written", slot));
      end
      for (int w = 0; w < RECORD_BEATS; w++) begin
        bit [AXI_ADDR_W-1:0] addr = memory.slot_addr(index) + AXI_ADDR_W'(8 * w);
        record[AXI_DATA_W*w+:AXI_DATA_W] = memory.memory.exists(addr) ? memory.memory[addr] : 'x;
      end
      if (memory.exposed.size() == 0) begin
        env.fail($sformatf("ring index %0d holds %s, which the model never wrote", slot, cq_env::record_text(record)));
        continue;
      end
      begin
        cq_record_t expected = memory.exposed.pop_front();
        if (record !== expected) begin
          env.mismatches++;
          env.fail($sformatf("ring record %0d at index %0d is %s, model %s", records_read, slot,
                             cq_env::record_text(record), cq_env::record_text(expected)));
        end
      end
      records_read++;
      env.ring_matched++;
    end
    env.write(REG_RING_HEAD, 32'((memory.head_count + take) % memory.ring_records()));
  endtask
endclass
