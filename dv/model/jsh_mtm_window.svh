// Register window of the meander unit on top of its model

class jsh_mtm_window;
  static function bit any_running(jsh_mtm_model model);
    foreach (model.channels[c]) if (model.channels[c].running) return 1;
    return 0;
  endfunction

  static function bit is_channel(bit [15:0] offset);
    return offset >= 16'h100 && offset < 16'h100 + 4 * NUM_CHANNELS && offset[1:0] == 0;
  endfunction

  // An accepted write, with the field masks of the chapter
  static function void apply(jsh_mtm_model model, bit [15:0] offset, bit [31:0] data);
    case (offset)
      16'h000: model.settings.sync = data;
      16'h004: model.settings.pattern = {2'b0, data[29:0]};
      16'h008: model.settings.mark = {20'b0, data[11:8], 3'b0, data[4:0]};
      16'h00C: model.settings.coh = {16'b0, data[15:0]};
      16'h014: if (data[16]) model.overflow = 0;
      default: ;
    endcase
  endfunction

  // The answer to a write: settings are refused while a channel runs, gaps answer SLVERR
  static function void write(jsh_mtm_model model, bit [15:0] offset, bit [31:0] data,
                             output bit error, output bit refused);
    error   = 0;
    refused = 0;
    if (offset <= 16'h00C && offset[1:0] == 0 && any_running(model)) refused = 1;
    else if (offset != 16'h014 && offset > 16'h00C && !is_channel(offset)) error = 1;
    else apply(model, offset, data);
  endfunction

  static function bit [31:0] fifo_status(jsh_mtm_model model);
    return {15'b0, model.overflow, 7'b0, 9'(model.fifo.size())};
  endfunction

  static function bit [31:0] channel(jsh_mtm_model model, int ch);
    jsh_mtm_channel state = model.channels[ch];
    return {19'b0, state.return_cause, 4'(state.returns), 4'(state.phase), state.candidate,
            state.polarity, state.lock, state.sync};
  endfunction
endclass
