// System memory behind one write source of the AXI master, with backpressure and error responses

class jsh_wsrc_mem;
  virtual jsh_wsrc_if vif;
  logic [AXI_DATA_W-1:0] words[logic [AXI_ADDR_W-1:0]];

  // Backpressure
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit aw_hold = 0;
  bit w_hold = 0;
  int b_delay_min = 0;
  int b_delay_max = 0;
  // Leave a cycle without a response after each one
  bit b_gap = 1;

  // Error injection: the response this many responses from now is SLVERR (-1 for none), and so
  // is every burst with a beat in the address window, whose beats are not stored
  int error_countdown = -1;
  logic [AXI_ADDR_W-1:0] error_low = '1;
  logic [AXI_ADDR_W-1:0] error_high = '0;

  // Counts
  int bursts = 0;
  int beats = 0;
  int responses = 0;
  int error_responses = 0;
  // Protocol errors of the source, which the testbench adds to its verdict
  int errors = 0;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
  } burst_t;

  burst_t addresses[$];
  int beat = 0;
  bit burst_error = 0;
  int response_delay[$];
  bit response_error[$];

  function new(virtual jsh_wsrc_if vif);
    this.vif = vif;
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR @%0t: memory: %s", $time, message);
  endfunction

  function logic [AXI_DATA_W-1:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    return words.exists(addr) ? words[addr] : '0;
  endfunction

  function bit in_error_window(logic [AXI_ADDR_W-1:0] addr);
    return addr >= error_low && addr <= error_high;
  endfunction

  function int in_flight();
    return addresses.size() + response_delay.size();
  endfunction

  task run();
    fork
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) clear();
        else step();
      end
    join_none
  endtask

  // Everything in flight is forgotten in reset
  function void clear();
    vif.aw_ready <= 1'b0;
    vif.w_ready <= 1'b0;
    vif.b_valid <= 1'b0;
    addresses.delete();
    response_delay.delete();
    response_error.delete();
    beat = 0;
    burst_error = 0;
  endfunction

  function void step();
    if (vif.aw_valid && vif.aw_ready) begin
      burst_t burst;
      burst.addr = vif.aw.addr;
      burst.beats = int'(vif.aw.len) + 1;
      addresses.push_back(burst);
      bursts++;
    end

    // Write data follows the order of the accepted addresses
    if (vif.w_valid && vif.w_ready) begin
      if (addresses.size() == 0) begin
        fail("write data before its address");
      end else begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = addresses[0].addr + AXI_ADDR_W'(beat * 8);
        if (in_error_window(addr)) burst_error = 1;
        else words[addr] = vif.w_data;
        beats++;
        if (vif.w_last != (beat == addresses[0].beats - 1))
          fail($sformatf("WLAST %b on beat %0d of %0d", vif.w_last, beat + 1, addresses[0].beats));
        if (vif.w_last) begin
          void'(addresses.pop_front());
          response_delay.push_back($urandom_range(b_delay_min, b_delay_max));
          response_error.push_back(burst_error);
          burst_error = 0;
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
    vif.aw_ready <= !aw_hold && ($urandom_range(0, 99) < aw_ready_pct);
    vif.w_ready <= !w_hold && ($urandom_range(0, 99) < w_ready_pct);

    // Responses in order, one cycle each, always taken by the source
    vif.b_valid <= 1'b0;
    if (response_delay.size() > 0 && !(vif.b_valid && b_gap)) begin
      if (response_delay[0] > 0) begin
        response_delay[0]--;
      end else begin
        bit error;
        void'(response_delay.pop_front());
        error = response_error.pop_front() || error_countdown == 0;
        if (error_countdown >= 0) error_countdown--;
        vif.b_valid <= 1'b1;
        vif.b_resp <= error ? 2'b10 : 2'b00;
        responses++;
        error_responses += error;
      end
    end
  endfunction
endclass
