// Radio plan of the two bands and the NCO words that follow from it

class jsh_frontend;
  static function real rf_base(int band);
    return (band == 0) ? 1602.0e6 : 1246.0e6;
  endfunction

  static function real rf_spacing(int band);
    return (band == 0) ? 0.5625e6 : 0.4375e6;
  endfunction

  // Slot numbers -7 to +6 sit symmetric about zero IF with slot 0 half a spacing up
  static function real if_base(int band);
    return rf_spacing(band) / 2.0;
  endfunction

  static function real slot_if(int band, int slot);
    return if_base(band) + real'(slot) * rf_spacing(band);
  endfunction

  static function real slot_rf(int band, int slot);
    return rf_base(band) + real'(slot) * rf_spacing(band);
  endfunction

  // Cycles per sample times 2^scale, rounded, modulo 2^32
  static function bit [31:0] word(real per_sample, int scale = 32);
    real scaled;
    longint whole;
    scaled = per_sample * (2.0 ** scale);
    whole  = longint'($floor(scaled + 0.5));
    return whole[31:0];
  endfunction

  static function real wrap_unit(real x);
    return x - $floor(x);
  endfunction
endclass
