// Front model against the NumPy front on one snapshot, and the search against the truth
module tb_acq_chain;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  initial begin
    string folder;
    int fd;
    bit [7:0] code;
    bit [31:0] word;
    byte unsigned snapshot[$];
    int ms;
    longint unsigned slot_word;
    longint unsigned rate;
    int shift;
    real truth_cell;
    real truth_hz;
    int y_i[];
    int y_q[];
    jsh_acq_block blocks[$];
    jsh_acq_model model;
    bit [31:0] slot_words[NUM_SLOTS];
    real distance;
    bit found;

    if (!$value$plusargs("CHAIN_DIR=%s", folder)) folder = "build/unit/fft_detect/chain";
    fd = $fopen({folder, "/truth.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d %d %d %f %f", ms, slot_word, rate, shift, truth_cell, truth_hz)
        != 6)
      jsh_check::fatal("cannot read the truth file");
    $fclose(fd);
    fd = $fopen({folder, "/snapshot.hex"}, "r");
    if (fd == 0) jsh_check::fatal("cannot open the snapshot");
    while ($fscanf(fd, "%h", code) == 1) snapshot.push_back(code);
    $fclose(fd);

    model = new();
    model.front.rate = rate[31:0];
    model.front.shift = shift;
    model.front.resample(snapshot, slot_word[31:0], ms, y_i, y_q);
    jsh_acq_front_model::blocks(y_i, y_q, blocks);

    fd = $fopen({folder, "/baseband.hex"}, "r");
    if (fd == 0) jsh_check::fatal("cannot open the baseband");
    for (int n = 0; n < 1024 * ms; n++) begin
      if ($fscanf(fd, "%h", word) != 1) begin
        jsh_check::fail("baseband file ends early");
        break;
      end
      jsh_check::expect_equal(y_i[n] & 255, word[31:24], $sformatf("I of sample %0d", n));
      jsh_check::expect_equal(y_q[n] & 255, word[23:16], $sformatf("Q of sample %0d", n));
      jsh_check::expect_equal(blocks[n/1024].i_rot[n%1024] & 255, word[15:8],
                              $sformatf("rotated I of sample %0d", n));
      jsh_check::expect_equal(blocks[n/1024].q_rot[n%1024] & 255, word[7:0],
                              $sformatf("rotated Q of sample %0d", n));
    end
    $fclose(fd);

    foreach (slot_words[k]) slot_words[k] = slot_word[31:0];
    model.slot_mask = 14'h0001;
    model.nc_blocks = ms;
    model.alpha = 966;
    model.search(snapshot, slot_words, ms);
    found = 0;
    for (int e = 0; e < model.lists[0].size(); e++) begin
      distance = real'(model.lists[0][e].code_cell) - truth_cell;
      if (distance > 1024.0) distance -= 2048.0;
      if (distance < -1024.0) distance += 2048.0;
      $display("entry %0d: cell %0d doppler %0d power %0d", e, model.lists[0][e].code_cell,
               model.lists[0][e].doppler, model.lists[0][e].power);
      if (distance <= 2.0 && distance >= -2.0 &&
          real'(model.lists[0][e].doppler) * 500.0 - truth_hz <= 500.0 &&
          real'(model.lists[0][e].doppler) * 500.0 - truth_hz >= -500.0)
        found = 1;
    end
    if (!found)
      jsh_check::fail($sformatf("no entry near cell %.2f and %.1f Hz", truth_cell, truth_hz));
    if (jsh_check::errors == 0) $display("PASS acq_chain");
    else $display("FAIL acq_chain: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
