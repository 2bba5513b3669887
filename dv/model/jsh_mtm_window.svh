// Register window of the meander unit

class jsh_mtm_window;
  static function bit [31:0] mask(bit [15:0] offset);
    case (offset)
      REG_MTM_SYNC: return 32'hFFFF_FFFF;
      REG_MTM_PATTERN: return 32'h3FFF_FFFF;
      REG_MTM_MARK: return 32'h0000_0F1F;
      REG_MTM_COH: return 32'h0000_FFFF;
      default: return 0;
    endcase
  endfunction

  static function bit is_setting(bit [15:0] offset);
    return offset == REG_MTM_SYNC || offset == REG_MTM_PATTERN || offset == REG_MTM_MARK ||
        offset == REG_MTM_COH;
  endfunction

  // Registers are decoded on their word address
  static function bit exists(bit [15:0] offset);
    bit [15:0] word = {offset[15:2], 2'b00};
    if (is_setting(word) || word == REG_MTM_FIFO || word == REG_MTM_FIFO_STATUS) return 1;
    return word >= REG_MTM_CH0 && word < REG_MTM_CH0 + 16'(4 * NUM_CHANNELS);
  endfunction

  static function bit [31:0] channel(jsh_mtm_model model, int ch);
    return model.channels[ch].status();
  endfunction

  static function bit [31:0] fifo_status(jsh_mtm_model model);
    return {15'b0, model.overflow, 7'b0, 9'(model.fifo.size())};
  endfunction

  // A write the unit accepted
  static function void apply(jsh_mtm_model model, bit [15:0] offset, bit [31:0] data);
    bit [15:0] word = {offset[15:2], 2'b00};
    case (word)
      REG_MTM_SYNC: model.settings.sync = data & mask(word);
      REG_MTM_PATTERN: model.settings.pattern = data & mask(word);
      REG_MTM_MARK: model.settings.mark = data & mask(word);
      REG_MTM_COH: model.settings.coh = data & mask(word);
      REG_MTM_FIFO_STATUS: if (data[16]) model.overflow = 0;
      default: ;
    endcase
  endfunction

  // Settings are refused while a channel runs, and writes to read-only registers are ignored.
  // A refusal has no error flag on the unit's bus, the host turns it into SLVERR.
  static function void write(jsh_mtm_model model, bit [15:0] offset, bit [31:0] data,
                             output bit error, output bit refused);
    bit [15:0] word = {offset[15:2], 2'b00};
    error = !exists(offset);
    refused = 0;
    if (error) return;
    if (is_setting(word) && model.any_running()) begin
      refused = 1;
      return;
    end
    apply(model, offset, data);
  endfunction

  // A read, which pops the FIFO
  static function void read(jsh_mtm_model model, bit [15:0] offset, output bit [31:0] data,
                            output bit error);
    bit [15:0] word = {offset[15:2], 2'b00};
    error = !exists(offset);
    data = 0;
    if (error) return;
    case (word)
      REG_MTM_SYNC: data = model.settings.sync;
      REG_MTM_PATTERN: data = model.settings.pattern;
      REG_MTM_MARK: data = model.settings.mark;
      REG_MTM_COH: data = model.settings.coh;
      REG_MTM_FIFO: if (model.fifo.size() > 0) data = model.fifo.pop_front();
      REG_MTM_FIFO_STATUS: data = fifo_status(model);
      default: data = channel(model, int'((word - REG_MTM_CH0) >> 2));
    endcase
  endfunction
endclass
