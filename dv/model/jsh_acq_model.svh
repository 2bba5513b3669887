// Capture image and search of the acquisition front and FFT correlator, as result records

class jsh_acq_model;
  jsh_acq_front_model front;
  jsh_acq_corr corr;

  // Search registers
  bit [NUM_SLOTS-1:0] slot_mask = '0;
  int doppler_centre = 0;
  int half_rows = 10;
  int nc_blocks = 1;
  int alpha = 0;

  // Result records of the last search, by slot index
  bit [63:0] records[NUM_SLOTS][8];
  jsh_acq_entry lists[NUM_SLOTS][$];
  int clipped[NUM_SLOTS];

  function new();
    front = new();
    corr = new();
  endfunction

  // Words of the snapshot image as the capture writes them, zero bytes past the end
  static function void image(byte unsigned snapshot[$], output bit [63:0] words[]);
    words = new[(snapshot.size() + 7) / 8];
    foreach (words[w]) begin
      words[w] = '0;
      for (int j = 0; j < 8; j++)
        if (8 * w + j < snapshot.size()) words[w][8*j+:8] = snapshot[8*w+j];
    end
  endfunction

  function void search(byte unsigned snapshot[$], bit [31:0] slot_words[NUM_SLOTS],
                       int capture_ms);
    int y_i[];
    int y_q[];
    jsh_acq_block blocks[$];
    corr.doppler_centre = doppler_centre;
    corr.half_rows = half_rows;
    corr.nc_blocks = nc_blocks;
    corr.alpha = alpha;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lists[slot].delete();
      clipped[slot] = 0;
      if (!slot_mask[slot]) continue;
      front.resample(snapshot, slot_words[slot], capture_ms, y_i, y_q);
      clipped[slot] = front.clipped;
      jsh_acq_front_model::blocks(y_i, y_q, blocks);
      corr.search(blocks, capture_ms, lists[slot]);
      jsh_acq_corr::record(lists[slot], slot, records[slot], clipped[slot]);
    end
  endfunction
endclass
