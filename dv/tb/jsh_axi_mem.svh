// System memory behind the AXI4 master, with backpressure, reordering and error responses

class jsh_axi_burst;
  bit [AXI_ID_W-1:0] id;
  bit [AXI_ADDR_W-1:0] addr;
  int beats;
  bit [1:0] resp;
  // Cycle from which a read burst may return data
  longint unsigned due;
endclass

class jsh_axi_mem;
  virtual jsh_axi_if vif;
  bit [63:0] words[bit [AXI_ADDR_W-4:0]];

  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int ar_ready_pct = 100;
  int b_delay_max = 0;
  // Writes that touch this window get the error response below
  bit [AXI_ADDR_W-1:0] error_low = '1;
  bit [AXI_ADDR_W-1:0] error_high = '0;
  bit [1:0] error_resp = 2'b10;
  // Every write burst of this ID gets the error response (-1 for none)
  int error_id = -1;
  // Cycles from an accepted read address to its first data beat, and gaps between beats
  int r_latency = 0;
  int r_valid_pct = 100;
  // Reads that touch this window get the error response, with the data as stored
  bit [AXI_ADDR_W-1:0] read_error_low = '1;
  bit [AXI_ADDR_W-1:0] read_error_high = '0;
  int read_errors = 0;
  // Holds AWREADY and WREADY low while set, for stalls of an exact length
  bit write_hold = 0;
  longint unsigned cycle = 0;

  jsh_axi_burst aw_queue[$];
  jsh_axi_burst ar_queue[$];
  jsh_axi_burst b_waiting[AXI_ID_W**2][$];
  jsh_axi_burst current_write;
  bit [63:0] current_data[$];
  jsh_coverage cov;
  int aw_stall = 0;
  int current_beat = 0;
  int beats_written = 0;
  int bursts_by_id[int];

  // What a reset found in flight
  int dropped_addresses = 0;
  int dropped_partial_bursts = 0;
  int dropped_responses = 0;
  int dropped_reads = 0;

  function new(virtual jsh_axi_if vif);
    this.vif = vif;
  endfunction

  function bit [63:0] read_word(bit [AXI_ADDR_W-1:0] addr);
    if (!words.exists(addr[AXI_ADDR_W-1:3])) return '0;
    return words[addr[AXI_ADDR_W-1:3]];
  endfunction

  function void write_word(bit [AXI_ADDR_W-1:0] addr, bit [63:0] data);
    words[addr[AXI_ADDR_W-1:3]] = data;
  endfunction

  function bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function int in_flight();
    int count;
    count = aw_queue.size() + ar_queue.size() + (current_write != null);
    foreach (b_waiting[id]) count += b_waiting[id].size();
    return count;
  endfunction

  // A reset of the memory side together with the core. Every burst in flight is forgotten:
  // addresses without data, the burst whose data is half taken, owed write responses and reads.
  // Beats already taken stay written. Call it in the cycle the core reset is asserted.
  function void reset();
    dropped_addresses += aw_queue.size();
    dropped_partial_bursts += (current_write != null);
    dropped_reads += ar_queue.size();
    foreach (b_waiting[id]) begin
      dropped_responses += b_waiting[id].size();
      b_waiting[id].delete();
    end
    dropped_responses += (vif.bvalid === 1'b1);
    dropped_reads += (vif.rvalid === 1'b1);
    aw_queue.delete();
    ar_queue.delete();
    current_write = null;
    current_beat  = 0;
    vif.awready <= 0;
    vif.wready  <= 0;
    vif.bvalid  <= 0;
    vif.arready <= 0;
    vif.rvalid  <= 0;
    vif.rlast   <= 0;
  endfunction

  task run();
    vif.awready <= 0;
    vif.wready <= 0;
    vif.bvalid <= 0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.arready <= 0;
    vif.rvalid <= 0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 0;
    fork
      write_side();
      response_side();
      read_side();
    join_none
  endtask

  task write_side();
    jsh_axi_burst burst;
    forever begin
      @(posedge vif.clk);
      if (vif.awvalid === 1'b1 && vif.awready) begin
        burst = new();
        burst.id = vif.awid;
        burst.addr = vif.awaddr;
        burst.beats = int'(vif.awlen) + 1;
        burst.resp = (error_id == int'(vif.awid)) ? error_resp : 2'b00;
        aw_queue.push_back(burst);
        if (bursts_by_id.exists(int'(burst.id))) bursts_by_id[int'(burst.id)]++;
        else bursts_by_id[int'(burst.id)] = 1;
      end
      // Write data follows the order of the accepted addresses
      if (vif.wvalid === 1'b1 && vif.wready) begin
        if (current_write == null && aw_queue.size() > 0) begin
          current_write = aw_queue.pop_front();
          current_beat  = 0;
          current_data.delete();
        end
        if (current_write == null) begin
          jsh_check::fail("write data without an accepted address");
        end else begin
          if (current_write.addr + current_beat * 8 >= error_low &&
              current_write.addr + current_beat * 8 <= error_high)
            current_write.resp = error_resp;
          else write_word(current_write.addr + current_beat * 8, vif.wdata);
          current_data.push_back(vif.wdata);
          beats_written++;
          current_beat++;
          if (vif.wlast !== (current_beat == current_write.beats))
            jsh_check::fail(
                $sformatf(
                "WLAST %b on beat %0d of %0d", vif.wlast, current_beat, current_write.beats));
          if (current_beat == current_write.beats) begin
            if (cov != null)
              cov.on_write_burst(int'(current_write.id), int'(current_write.resp), current_data);
            b_waiting[current_write.id].push_back(current_write);
            current_write = null;
          end
        end
      end
      // Stalls of the address handshake over 1,000 cycles
      if (vif.awvalid === 1'b1 && !vif.awready) aw_stall++;
      else aw_stall = 0;
      if (aw_stall == 1000 && cov != null) cov.on_aw_stall();
      vif.awready <= chance(aw_ready_pct) && !write_hold;
      // Data may wait for its address, so ready only once one is known
      vif.wready <= chance(
          w_ready_pct
      ) && (current_write != null || aw_queue.size() > 0 || (vif.awvalid === 1'b1 && vif.awready))
          && !write_hold;
    end
  endtask

  // One response at a time, picking a random ID when several are due
  task response_side();
    int ids[$];
    int pick;
    jsh_axi_burst burst;
    forever begin
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready === 1'b1) vif.bvalid <= 0;
      else if (vif.bvalid) continue;
      ids.delete();
      foreach (b_waiting[id]) if (b_waiting[id].size() > 0) ids.push_back(id);
      if (ids.size() == 0) continue;
      if (b_delay_max > 0) repeat ($urandom_range(0, b_delay_max)) @(posedge vif.clk);
      pick = ids[$urandom_range(0, ids.size()-1)];
      // A reset during the delay may have dropped the response
      if (b_waiting[pick].size() == 0) continue;
      burst = b_waiting[pick].pop_front();
      vif.bvalid <= 1;
      vif.bid <= burst.id;
      vif.bresp <= burst.resp;
    end
  endtask

  task read_side();
    jsh_axi_burst burst;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.arvalid === 1'b1 && vif.arready) begin
        burst = new();
        burst.id = vif.arid;
        burst.addr = vif.araddr;
        burst.beats = int'(vif.arlen) + 1;
        burst.due = cycle + longint'(r_latency);
        ar_queue.push_back(burst);
      end
      vif.arready <= chance(ar_ready_pct) && ar_queue.size() < 4;
      if (ar_queue.size() > 0 && ar_queue[0].due <= cycle && chance(r_valid_pct) &&
          !(vif.rvalid && vif.rready !== 1'b1)) begin
        burst = ar_queue[0];
        vif.rvalid <= 1;
        vif.rid <= burst.id;
        vif.rdata <= read_word(burst.addr);
        if (burst.addr >= read_error_low && burst.addr <= read_error_high) begin
          vif.rresp <= 2'b10;
          read_errors++;
        end else begin
          vif.rresp <= 2'b00;
        end
        vif.rlast <= (burst.beats == 1);
        burst.addr += 8;
        burst.beats--;
        if (burst.beats == 0) void'(ar_queue.pop_front());
      end else if (vif.rvalid && vif.rready === 1'b1) begin
        vif.rvalid <= 0;
        vif.rlast  <= 0;
      end
    end
  endtask
endclass
