// Host side of the record ring: takes whole records and frees their space

class jsh_ring_reader;
  jsh_axil_master bus;
  jsh_axi_mem mem;
  jsh_coverage cov;
  bit [AXI_ADDR_W-1:0] base;
  int size;
  int read_offset = 0;
  int records = 0;
  int words = 0;

  function new(jsh_axil_master bus, jsh_axi_mem mem);
    this.bus = bus;
    this.mem = mem;
  endfunction

  function void place(bit [AXI_ADDR_W-1:0] base, int size);
    this.base   = base;
    this.size   = size;
    read_offset = 0;
  endfunction

  // Returns the records between the host and hardware offsets
  task poll(output jsh_record taken[$]);
    bit [31:0] write_offset;
    int length;
    int offset;
    bit wrapped;
    jsh_record record;
    taken.delete();
    bus.read_ok(WIN_MEAS + REG_RING_WR, write_offset);
    if (write_offset % 8 != 0 || write_offset >= size) begin
      jsh_check::fail($sformatf("RING_WR 0x%0h outside a ring of %0d bytes", write_offset, size));
      return;
    end
    offset = read_offset;
    if (cov != null) cov.on_ring_fill((int'(write_offset) - read_offset + size) % size);
    while (offset != int'(write_offset)) begin
      record = new();
      record.seen_at = $time;
      record.add(mem.read_word(base + offset));
      wrapped = 0;
      length = int'(record.words[0][47:44]);
      if (length == 0) begin
        jsh_check::fail($sformatf("record of length 0 at ring offset 0x%0h", offset));
        return;
      end
      for (int k = 1; k < length; k++) begin
        offset = (offset + 8) % size;
        if (offset == 0) wrapped = 1;
        if (offset == int'(write_offset)) begin
          jsh_check::fail(
              $sformatf(
              "record at ring offset 0x%0h runs past RING_WR 0x%0h", read_offset, write_offset));
          return;
        end
        record.add(mem.read_word(base + offset));
      end
      offset = (offset + 8) % size;
      taken.push_back(record);
      if (cov != null) cov.on_record(record, wrapped);
      records++;
      words += length;
      read_offset = offset;
    end
    bus.write_ok(WIN_MEAS + REG_RING_RD, read_offset);
  endtask
endclass
