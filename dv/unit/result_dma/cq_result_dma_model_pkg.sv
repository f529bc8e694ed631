// Result DMA reference model

package cq_result_dma_model_pkg;

  import cq_pkg::*;

  localparam int unsigned PAGE_BYTES = 4096;

  typedef struct {
    cq_record_t  record;
    bit          last;
    int unsigned serial;
  } dma_record_t;

  // Why a burst may stop short of four records
  typedef enum int {
    STOP_FULL,
    STOP_PAGE,
    STOP_RING_END,
    STOP_ROOM,
    STOP_RESULT_END,
    STOP_NONE
  } dma_stop_e;

  // One burst from its address to its write response
  class dma_burst;
    longint unsigned address;
    int unsigned     first;
    dma_record_t     records    [$];
    int unsigned     beats_sent;
    bit              accepted;
    bit              stale;
    bit              stray;
    dma_stop_e       stop;
    int unsigned     page_limit;

    function int unsigned beats();
      return records.size() * RECORD_BEATS;
    endfunction

    function logic [AXI_DATA_W-1:0] beat_data(int unsigned beat);
      return records[beat/RECORD_BEATS].record[(beat%RECORD_BEATS)*AXI_DATA_W+:AXI_DATA_W];
    endfunction
  endclass

  // Ring, buffer and counts as the specification defines them
  class cq_result_dma_model;
    longint unsigned base_address;
    int unsigned     size_log2;

    int unsigned     tail;
    int unsigned     issue;
    bit              error_set;
    int unsigned     restart_wait;
    dma_record_t     buffer                   [$];
    dma_burst        bursts                   [$];
    dma_record_t     ring[int unsigned];
    bit              ring_valid[int unsigned];
    int unsigned     tail_steps               [$];

    longint unsigned accepted;
    longint unsigned written;
    longint unsigned dropped;
    longint unsigned discarded;
    longint unsigned response_errors;

    function new();
      base_address = 0;
      size_log2 = RING_SIZE_MIN;
      reset();
    endfunction

    // Reset the block; the ring settings come from the registers
    function void reset();
      tail = 0;
      issue = 0;
      error_set = 1'b0;
      restart_wait = 0;
      buffer.delete();
      bursts.delete();
      ring.delete();
      ring_valid.delete();
      tail_steps.delete();
      accepted = 0;
      written = 0;
      dropped = 0;
      discarded = 0;
      response_errors = 0;
    endfunction

    function int unsigned ring_records();
      return 1 << size_log2;
    endfunction

    function int unsigned wrap(longint unsigned index);
      return int'(index % ring_records());
    endfunction

    function longint unsigned address_of(int unsigned index);
      return base_address + longint'(RECORD_BYTES) * index;
    endfunction

    // Count the free room seen with a given head
    function int unsigned room(int unsigned head);
      return ring_records() - 1 - wrap(longint'(issue) + ring_records() - wrap(head));
    endfunction

    function int unsigned to_page_end();
      return int'((PAGE_BYTES - address_of(issue) % PAGE_BYTES) / RECORD_BYTES);
    endfunction

    function int unsigned to_ring_end();
      return ring_records() - issue;
    endfunction

    // Find the largest burst that the limits allow, and the limit that sets it
    function int unsigned limit(int unsigned head, output dma_stop_e stop);
      int unsigned count = BURST_RECORDS;
      stop = STOP_FULL;
      if (to_page_end() < count) begin
        count = to_page_end();
        stop  = STOP_PAGE;
      end
      if (to_ring_end() < count) begin
        count = to_ring_end();
        stop  = STOP_RING_END;
      end
      if (room(head) < count) begin
        count = room(head);
        stop  = STOP_ROOM;
      end
      return count;
    endfunction

    function bit blocked();
      return error_set || (restart_wait != 0);
    endfunction

    // Size and reason of the burst that may be issued now, 0 when none may
    function int unsigned ready_burst(int unsigned head, output dma_stop_e stop);
      int unsigned count;
      count = limit(head, stop);
      if (blocked() || count == 0) begin
        return 0;
      end
      if (buffer.size() < count) begin
        count = buffer.size();
        stop  = STOP_RESULT_END;
        if (count == 0 || !buffer[count-1].last) begin
          return 0;
        end
      end
      return count;
    endfunction

    // Take a record from the record port
    function void accept(dma_record_t item);
      accepted++;
      if (error_set) begin
        dropped++;
      end else begin
        buffer.push_back(item);
      end
    endfunction

    // Bind the oldest records to a newly presented address. The heads are those of the last
    // few cycles, because the block may size the burst on a head that is a little old.
    function string present(longint unsigned address, int unsigned length, int unsigned heads[$],
                            output dma_burst burst);
      string message;
      message = check_burst(address, length, heads, burst);
      if (message != "") begin
        bind_stray(address, (length + 1) / RECORD_BEATS);
      end
      return message;
    endfunction

    // Keep a refused burst on the books, so that its beats and response raise no further
    // errors. It takes what is buffered and moves neither the tail nor the counts.
    function void bind_stray(longint unsigned address, int unsigned count);
      dma_burst    burst;
      dma_record_t filler;
      burst = new();
      burst.address = address;
      burst.first = issue;
      burst.stale = 1'b1;
      burst.stray = 1'b1;
      burst.stop = STOP_NONE;
      filler.record = '0;
      filler.last = 1'b0;
      filler.serial = 0;
      for (int i = 0; i < int'(count); i++) begin
        burst.records.push_back((buffer.size() != 0) ? buffer.pop_front() : filler);
      end
      bursts.push_back(burst);
      issue = wrap(issue + count);
    endfunction

    function string check_burst(longint unsigned address, int unsigned length,
                                int unsigned heads[$], output dma_burst burst);
      int unsigned count;
      int unsigned room_now;
      dma_stop_e   stop;
      bit          reason;

      burst = null;
      count = (length + 1) / RECORD_BEATS;
      if (restart_wait != 0) begin
        return $sformatf(
            "address issued while %0d bursts from before the error clear owe a response",
            restart_wait
        );
      end
      if (address != address_of(issue)) begin
        return $sformatf("burst at %h, expected the issue pointer %0d at %h", address, issue,
                         address_of(issue));
      end
      if (count > buffer.size()) begin
        return $sformatf("burst of %0d records with %0d buffered", count, buffer.size());
      end
      void'(limit(heads[0], stop));
      if (count > to_page_end() || count > to_ring_end() || count > room(heads[0])) begin
        return $sformatf(
            "burst of %0d records at index %0d with %0d to the page end, %0d to the ring end and %0d free",
            count,
            issue,
            to_page_end(),
            to_ring_end(),
            room(
                heads[0]
            )
        );
      end

      // A short burst needs a limit or the end of a result
      reason = 1'b0;
      stop   = STOP_NONE;
      if (count == BURST_RECORDS) begin
        reason = 1'b1;
        stop   = STOP_FULL;
      end else if (count == to_page_end()) begin
        reason = 1'b1;
        stop   = STOP_PAGE;
      end else if (count == to_ring_end()) begin
        reason = 1'b1;
        stop   = STOP_RING_END;
      end else if (buffer[count-1].last) begin
        reason = 1'b1;
        stop   = STOP_RESULT_END;
      end else begin
        foreach (heads[i]) begin
          room_now = room(heads[i]);
          if (count == room_now) begin
            reason = 1'b1;
            stop   = STOP_ROOM;
          end
        end
      end
      if (!reason) begin
        return $sformatf(
            "burst of %0d records at index %0d ends inside a result with no limit reached",
            count,
            issue
        );
      end

      burst = new();
      burst.address = address;
      burst.first = issue;
      burst.beats_sent = 0;
      burst.accepted = 1'b0;
      burst.stale = 1'b0;
      burst.stray = 1'b0;
      burst.stop = stop;
      burst.page_limit = to_page_end();
      for (int i = 0; i < int'(count); i++) begin
        burst.records.push_back(buffer.pop_front());
      end
      bursts.push_back(burst);
      issue = wrap(issue + count);
      return "";
    endfunction

    function string accept_address();
      foreach (bursts[i]) begin
        if (!bursts[i].accepted) begin
          bursts[i].accepted = 1'b1;
          return "";
        end
      end
      return "address handshake with no address presented";
    endfunction

    function int unsigned bursts_accepted();
      int unsigned count = 0;
      foreach (bursts[i]) count += int'(bursts[i].accepted);
      return count;
    endfunction

    function int unsigned beats_owed();
      int unsigned count = 0;
      foreach (bursts[i]) count += bursts[i].beats() - bursts[i].beats_sent;
      return count;
    endfunction

    // Burst that the next W beat belongs to, or null
    function dma_burst beat_owner();
      foreach (bursts[i]) begin
        if (bursts[i].beats_sent < bursts[i].beats()) return bursts[i];
      end
      return null;
    endfunction

    function string beat(logic [AXI_DATA_W-1:0] data, logic last);
      dma_burst    burst;
      int unsigned index;
      burst = beat_owner();
      if (burst == null) begin
        return "W beat with no presented address owing it";
      end
      index = burst.beats_sent;
      burst.beats_sent++;
      if (last != (burst.beats_sent == burst.beats())) begin
        return $sformatf("wlast %0b on beat %0d of %0d", last, index, burst.beats());
      end
      if (!burst.stray && data !== burst.beat_data(index)) begin
        return $sformatf(
            "beat %0d of the burst at %h is %h, expected %h (record %0d)",
            index,
            burst.address,
            data,
            burst.beat_data(
                index
            ),
            burst.records[index/RECORD_BEATS].serial
        );
      end
      return "";
    endfunction

    // Take a write response, in issue order
    function string response(logic [1:0] resp);
      dma_burst burst;
      if (bursts.size() == 0 || !bursts[0].accepted) begin
        return "write response with no burst in flight";
      end
      burst = bursts.pop_front();
      if (burst.beats_sent != burst.beats()) begin
        return "write response before the last W beat";
      end
      if (restart_wait != 0) begin
        restart_wait--;
        if (restart_wait == 0) begin
          issue = tail;
        end
      end
      if (resp == AXI_RESP_OKAY) begin
        if (!burst.stale && !error_set) begin
          foreach (burst.records[i]) begin
            ring[wrap(burst.first+i)] = burst.records[i];
            ring_valid[wrap(burst.first+i)] = 1'b1;
          end
          written += burst.records.size();
          tail = wrap(burst.first + burst.records.size());
          tail_steps.push_back(tail);
        end
        return "";
      end
      // A failure enters the error state, also one from before an error clear that arrives
      // before the restart, which then drops the records buffered since the clear
      response_errors++;
      if (!error_set) begin
        error_set = 1'b1;
        if (!burst.stale) dropped += burst.records.size();
        foreach (bursts[i]) begin
          if (!bursts[i].stale) begin
            dropped += bursts[i].records.size();
            bursts[i].stale = 1'b1;
          end
        end
        dropped += buffer.size();
        buffer.delete();
      end
      return "";
    endfunction

    // Software clears the response error; restart at the tail once older bursts answer
    function void error_clear();
      if (!error_set) begin
        return;
      end
      error_set = 1'b0;
      foreach (bursts[i]) bursts[i].stale = 1'b1;
      restart_wait = bursts.size();
      if (restart_wait == 0) begin
        issue = tail;
      end
    endfunction

    // Accepted write of the ring settings while idle
    function void restart(longint unsigned base, int unsigned size);
      base_address = base;
      size_log2 = size;
      if (tail != 0) tail_steps.push_back(0);
      tail  = 0;
      issue = 0;
      ring.delete();
      ring_valid.delete();
    endfunction

    // Soft clear: drop the records that no presented burst needs, without counting them
    function void flush();
      discarded += buffer.size();
      buffer.delete();
    endfunction

    function bit empty();
      return buffer.size() == 0 && bursts.size() == 0;
    endfunction
  endclass

endpackage
