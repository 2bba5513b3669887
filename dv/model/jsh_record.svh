// One record of the ring, expected or seen

class jsh_record;
  bit [63:0] words[$];
  // Bits of each word that the specification pins; the rest are not compared
  bit [63:0] masks[$];
  // Position of the channel's sample order, for reports
  longint unsigned sample;
  time seen_at;

  function rec_hdr_t header();
    return rec_hdr_t'(words[0]);
  endfunction

  function int rtype();
    return int'(words[0][63:56]);
  endfunction

  function int channel();
    return int'(words[0][55:48]);
  endfunction

  function int band();
    return int'(words[0][40]);
  endfunction

  function void add(bit [63:0] word, bit [63:0] mask = '1);
    words.push_back(word);
    masks.push_back(mask);
  endfunction

  static function string type_name(int rtype);
    case (rtype)
      1: return "TIC";
      2: return "MEAS";
      3: return "DUMP";
      4: return "STRING";
      5: return "STATUS";
      default: return $sformatf("TYPE%0d", rtype);
    endcase
  endfunction

  function string sprint();
    string text;
    text = $sformatf("%s ch %0d", type_name(rtype()), channel());
    foreach (words[k]) text = {text, $sformatf(" %016h", words[k])};
    return text;
  endfunction

  // Compare a seen record against this expected one; returns a description of
  // the first difference or an empty string
  function string compare(jsh_record seen);
    if (seen.words.size() != words.size())
      return $sformatf("length %0d, expected %0d", seen.words.size(), words.size());
    foreach (words[k]) begin
      if (((seen.words[k] ^ words[k]) & masks[k]) != 0)
        return $sformatf(
            "word %0d is %016h, expected %016h (mask %016h)", k, seen.words[k], words[k], masks[k]
        );
    end
    return "";
  endfunction
endclass

// Header word with the sequence number left for the scoreboard
function automatic bit [63:0] jsh_header(int rtype, int channel, int length, bit [3:0] flags,
                                         bit [7:0] tbgen);
  rec_hdr_t hdr;
  hdr.rtype = 8'(rtype);
  hdr.ch = 8'(channel);
  hdr.len = 4'(length);
  hdr.flags = flags;
  hdr.tbgen = tbgen;
  hdr.seq = '0;
  return 64'(hdr);
endfunction

localparam bit [63:0] JSH_HEADER_MASK = 64'hFFFF_F7FF_0000_0000;
