// Trials written by acq_detect.py: plain and rotated blocks, and the NumPy record

class jsh_acq_trial;
  jsh_acq_block blocks[$];
  bit [63:0] expected[8];

  function bit load(string folder, int index, int count);
    int fd;
    bit [15:0] sample;
    bit [63:0] word;
    string path;

    path = $sformatf("%s/trial%0d.blk", folder, index);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jsh_check::fail($sformatf("cannot open %s", path));
      return 0;
    end
    blocks.delete();
    for (int b = 0; b < count; b++) begin
      jsh_acq_block block = new();
      blocks.push_back(block);
    end
    for (int rotated = 0; rotated < 2; rotated++) begin
      for (int b = 0; b < count; b++) begin
        for (int n = 0; n < 1024; n++) begin
          if ($fscanf(fd, "%h", sample) != 1) begin
            jsh_check::fail($sformatf("%s ends early", path));
            $fclose(fd);
            return 0;
          end
          if (rotated) begin
            blocks[b].i_rot[n] = int'($signed(sample[15:8]));
            blocks[b].q_rot[n] = int'($signed(sample[7:0]));
          end else begin
            blocks[b].i[n] = int'($signed(sample[15:8]));
            blocks[b].q[n] = int'($signed(sample[7:0]));
          end
        end
      end
    end
    $fclose(fd);

    path = $sformatf("%s/trial%0d.rec", folder, index);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      jsh_check::fail($sformatf("cannot open %s", path));
      return 0;
    end
    for (int w = 0; w < 8; w++) begin
      if ($fscanf(fd, "%h", word) != 1) begin
        jsh_check::fail($sformatf("%s ends early", path));
        $fclose(fd);
        return 0;
      end
      expected[w] = word;
    end
    $fclose(fd);
    return 1;
  endfunction
endclass
