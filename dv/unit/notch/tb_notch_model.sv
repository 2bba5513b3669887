// Notch model against the vectors of the NumPy fixed-point model
module tb_notch_model;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  initial begin
    string path;
    string line;
    string word;
    int fd;
    int errors;
    int samples;
    int notched;
    int rises;
    jsh_notch_cascade cascade;

    if (!$value$plusargs("VECTORS=%s", path)) $fatal(1, "no +VECTORS= file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    cascade = new();
    errors = 0;
    samples = 0;
    notched = 0;
    rises = 0;

    while ($fgets(line, fd)) begin
      if (line.len() < 2) continue;
      if (line[0] == "#") begin
        int s;
        longint unsigned a;
        longint unsigned b;
        if ($sscanf(line, "# stage %d %d %d", s, a, b) == 3) begin
          cascade.write_ctrl(s, 32'(a));
          cascade.write_freq(s, 32'(b));
        end else if ($sscanf(line, "# gain %d", a) == 1) begin
          cascade.write_gain(32'(a));
        end else if ($sscanf(line, "# commit %d", a) == 1) begin
          cascade.write_at_lo(32'(a));
          cascade.write_at_hi(32'(a >> 32));
          if (cascade.commit(a) != 0) begin
            $display("ERROR commit at %0d refused", a);
            errors++;
          end
        end
        continue;
      end

      begin
        longint unsigned index;
        int c_re, c_im, brk, cal, e_re, e_im, e_notched, e_detect, o_re, o_im;
        longint unsigned e_w0, e_w1, e_saturated, e_rises;
        bit o_notched;
        bit irq;
        if ($sscanf(line, "%d %d %d %d %d %d %d %d %d %d %d %d %d", index, c_re, c_im, brk, cal,
                    e_re, e_im, e_notched, e_w0, e_w1, e_detect, e_saturated, e_rises) != 13) begin
          $display("ERROR unparsed line: %s", line);
          errors++;
          continue;
        end
        cascade.process(index, c_re, c_im, brk, cal, o_re, o_im, o_notched, irq);
        samples++;
        notched += o_notched;
        rises += irq;
        if (o_re != e_re || o_im != e_im || o_notched != e_notched ||
            cascade.sections[0].w != e_w0 || cascade.sections[1].w != e_w1 ||
            {cascade.sections[1].detect, cascade.sections[0].detect} != e_detect ||
            cascade.saturated != e_saturated || cascade.rises != e_rises) begin
          errors++;
          if (errors < 10)
            $display("ERROR sample %0d: out %0d %0d notched %0d w %0d %0d detect %0d%0d sat %0d rises %0d, expected %s",
                     index, o_re, o_im, o_notched, cascade.sections[0].w, cascade.sections[1].w,
                     cascade.sections[1].detect, cascade.sections[0].detect, cascade.saturated,
                     cascade.rises, line);
        end
      end
    end
    $fclose(fd);

    if (samples < 1000) begin
      $display("FAIL notch model: only %0d samples in %s", samples, path);
      $fatal(1);
    end
    if (notched == 0 || rises == 0) begin
      $display("FAIL notch model: the vectors of %s notch %0d samples with %0d detector rises", path,
               notched, rises);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL notch model: %0d of %0d samples differ from %s", errors, samples, path);
      $fatal(1);
    end
    $display("PASS notch model: %0d samples of %s, %0d notched, %0d detector rises, %0d saturated",
             samples, path, notched, rises, cascade.saturated);
    $finish;
  end
endmodule
