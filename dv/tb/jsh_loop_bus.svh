// Stand-in for the design when the environment checks itself: a second model answers the
// registers and writes its own records into the ring, so every check runs against the model

class jsh_loop_bus extends jsh_axil_master;
  jsh_ref_model mirror;
  jsh_axi_mem mem;
  bit [AXI_ADDR_W-1:0] ring_base;
  int ring_size = 0;
  int ring_write = 0;
  int ring_read = 0;
  bit [31:0] seq = 0;
  longint unsigned tics_written[NUM_BANDS];
  bit [31:0] last_result = 0;

  function new(virtual jsh_axil_if vif, jsh_ref_model model, jsh_axi_mem mem);
    super.new(vif, model);
    this.mem = mem;
    mirror   = new();
    foreach (tics_written[b]) tics_written[b] = 0;
  endfunction

  function void put_record(jsh_record record);
    bit [63:0] word;
    int free;
    free = (ring_read - ring_write - 8 + ring_size) % ring_size;
    if (free < 8 * record.words.size()) begin
      jsh_check::fail("loopback ring full");
      return;
    end
    foreach (record.words[k]) begin
      word = record.words[k];
      if (k == 0) word[31:0] = seq;
      mem.write_word(ring_base + ring_write, word);
      ring_write = (ring_write + 8) % ring_size;
    end
    seq++;
  endfunction

  // Catch the mirror up with the samples that entered, and write what it formed
  function void refresh();
    jsh_record record;
    jsh_band_model band;
    longint unsigned tic_at;
    foreach (mirror.bands[b]) begin
      band = model.bands[b];
      while (mirror.bands[b].samples.size() < band.samples.size())
      mirror.bands[b].samples.push_back(band.samples[mirror.bands[b].samples.size()]);
      mirror.bands[b].index_seen = mirror.bands[b].count();
    end
    mirror.advance();
    foreach (mirror.channels[c]) begin
      while (mirror.channels[c].expected.size() > 0)
      put_record(mirror.channels[c].expected.pop_front());
    end
    foreach (mirror.bands[b]) begin
      band = mirror.bands[b];
      if (!band.tic_enable) continue;
      forever begin
        tic_at = band.tic_sample(tics_written[b]);
        if (tic_at >= band.count()) break;
        record = new();
        record.add(jsh_header(REC_TIC, 8'hFF, REC_TIC_WORDS, {3'b0, 1'(b)}, band.tbgen));
        record.add({16'b0, 8'b0, 8'b0, 32'(tics_written[b])});
        record.add(64'(mirror.bands[0].count()));
        record.add((NUM_BANDS == 2) ? 64'(mirror.bands[NUM_BANDS-1].count()) : 0);
        record.add(64'(tic_at));
        record.add(64'(band.tic_blank_count(tics_written[b])));
        put_record(record);
        tics_written[b]++;
      end
    end
  endfunction

  virtual task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    lock.get();
    @(posedge vif.clk);
    resp = 2'b00;
    if (addr == WIN_MEAS + REG_RING_BASE_LO) ring_base[31:0] = data;
    if (addr == WIN_MEAS + REG_RING_BASE_HI) ring_base[39:32] = data[7:0];
    if (addr == WIN_MEAS + REG_RING_SIZE) ring_size = data;
    if (addr == WIN_MEAS + REG_RING_RD) ring_read = data;
    refresh();
    model.reg_write(addr, data, resp);
    mirror.reg_write(addr, data, resp);
    if (addr == WIN_SCHED + REG_CMD) last_result = {8'b0, 8'b0, 2'b0, data[13:8], data[3:0], 4'b0};
    accesses++;
    lock.put();
  endtask

  virtual task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int band;
    lock.get();
    @(posedge vif.clk);
    refresh();
    resp = 2'b00;
    data = 0;
    if (addr == REG_ID) data = JSH_ID_VALUE;
    if (addr == REG_BUILD) data = {16'b0, 8'(NUM_CHANNELS), 4'(NUM_LANES), 4'(NUM_BANDS)};
    if (addr >= WIN_INPUT && addr < WIN_INPUT + NUM_BANDS * INPUT_BAND_STRIDE &&
        (addr - WIN_INPUT) % INPUT_BAND_STRIDE == REG_IN_INDEX_LO) begin
      band = int'((addr - WIN_INPUT) / INPUT_BAND_STRIDE);
      data = 32'(mirror.bands[band].count());
    end
    if (addr == WIN_SCHED + REG_CMD_RESULT) begin
      data = last_result;
      data[23:16] = mirror.channels[last_result[13:8]].gen + (last_result[7:4] == OP_START);
      mirror.reg_read(addr, data, resp);
    end
    if (addr >= WIN_CHAN && addr < WIN_CHAN + NUM_CHANNELS * CHAN_STRIDE &&
        (addr - WIN_CHAN) % CHAN_STRIDE == REG_CH_STATE)
      data = mirror.channels[(addr-WIN_CHAN)/CHAN_STRIDE].running ? 1 : 0;
    if (addr == WIN_MEAS + REG_RING_WR) data = ring_write;
    model.reg_read(addr, data, resp);
    accesses++;
    lock.put();
  endtask
endclass
