// Sample stream, slot tables, bias tables and TIC grid of one band

class jsh_bias_table;
  longint unsigned first_tic;
  bit [BIAS_W-1:0] code_bias[NUM_SLOTS];
  bit [BIAS_W-1:0] carr_bias[NUM_SLOTS];
endclass

typedef class jsh_cal_run;

class jsh_band_model;
  int band;
  jsh_cal_run cal;

  // Canonical samples as {q code, i code}, indexed by band sample index
  byte unsigned samples[$];

  // Input format in force (reset: 2 bits, sign-magnitude)
  int width = 2;
  int encoding = 0;
  bit [GEN_W-1:0] tbgen = 0;

  // Slot tables
  bit [31:0] nco_base = 0;
  bit [31:0] nco_spacing = 0;
  bit [4:0] first_slot = 5'h19;
  bit [31:0] chip_rate = 0;
  bit [31:0] ratio[NUM_SLOTS];
  bit [BIAS_W-1:0] staged_code_bias[NUM_SLOTS];
  bit [BIAS_W-1:0] staged_carr_bias[NUM_SLOTS];
  jsh_bias_table tables[$];

  // TIC grid
  bit tic_enable = 0;
  bit [31:0] tic_period = 0;
  bit [SAMPLE_IDX_W-1:0] tic_base = 0;

  // Lower bound of the writer's sample index from the last IN_INDEX_LO read
  longint unsigned index_seen = 0;

  function new(int band);
    jsh_bias_table reset_table;
    this.band = band;
    cal = new(band);
    foreach (ratio[i]) begin
      ratio[i] = 0;
      staged_code_bias[i] = 0;
      staged_carr_bias[i] = 0;
    end
    reset_table = new();
    reset_table.first_tic = 0;
    foreach (reset_table.code_bias[i]) begin
      reset_table.code_bias[i] = 0;
      reset_table.carr_bias[i] = 0;
    end
    tables.push_back(reset_table);
  endfunction

  function void add_sample(bit [ADC_W-1:0] raw_i, bit [ADC_W-1:0] raw_q);
    int value_i;
    int value_q;
    bit [3:0] code_i;
    bit [3:0] code_q;
    value_i = jsh_math::decode(raw_i, width, encoding);
    value_q = jsh_math::decode(raw_q, width, encoding);
    code_i  = 4'((value_i - 1) / 2);
    code_q  = 4'((value_q - 1) / 2);
    samples.push_back({code_q, code_i});
  endfunction

  function longint unsigned count();
    return longint'(samples.size());
  endfunction

  function bit [31:0] slot_carrier(int slot_index);
    return jsh_math::slot_word(nco_base, nco_spacing, first_slot, slot_index);
  endfunction

  function void commit(longint unsigned tic);
    jsh_bias_table table_new = new();
    table_new.first_tic = tic;
    table_new.code_bias = staged_code_bias;
    table_new.carr_bias = staged_carr_bias;
    tables.push_back(table_new);
  endfunction

  function jsh_bias_table table_for(longint unsigned tic);
    jsh_bias_table found = tables[0];
    foreach (tables[k]) if (tables[k].first_tic <= tic) found = tables[k];
    return found;
  endfunction

  function longint unsigned tic_sample(longint unsigned tic);
    return longint'(tic_base) + tic * longint'(tic_period);
  endfunction

  // Number of the first TIC at or after a sample, or -1 when the TIC is off
  function longint first_tic_from(longint unsigned sample);
    if (!tic_enable || tic_period == 0) return -1;
    if (sample <= tic_base) return 0;
    return (sample - tic_base + tic_period - 1) / tic_period;
  endfunction
endclass
