// Raw ADC code to canonical 4-bit sample code
module jsh_sample_fmt
  import jsh_pkg::*;
(
    input  logic  [ADC_W-1:0] i_raw,
    input  logic  [      1:0] i_width_m1,
    input  logic  [      1:0] i_enc,
    output code_t             o_code
);

  logic [ADC_W-1:0] field;
  logic             sign;
  logic [ADC_W-1:0] magnitude;
  logic [ADC_W-1:0] twos;
  logic [ADC_W-1:0] offset;

  // Sign bit and magnitude of an n-bit field
  always_comb begin
    field = '0;
    sign = 1'b0;
    magnitude = '0;
    unique case (i_width_m1)
      2'd0: begin
        field = {{3{i_raw[0]}}, i_raw[0]};
        sign  = i_raw[0];
      end
      2'd1: begin
        field = {{2{i_raw[1]}}, i_raw[1:0]};
        sign = i_raw[1];
        magnitude = {3'b000, i_raw[0]};
      end
      2'd2: begin
        field = {i_raw[2], i_raw[2:0]};
        sign = i_raw[2];
        magnitude = {2'b00, i_raw[1:0]};
      end
      default: begin
        field = i_raw;
        sign = i_raw[3];
        magnitude = {1'b0, i_raw[2:0]};
      end
    endcase
  end

  // Two's complement is the field sign-extended. Offset binary is the same
  // with the sign bit inverted, which flips every extended bit too.
  assign twos = field;
  always_comb begin
    offset = field;
    unique case (i_width_m1)
      2'd0: offset = ~field;
      2'd1: offset = {~field[3:1], field[0]};
      2'd2: offset = {~field[3:2], field[1:0]};
      default: offset = {~field[3], field[2:0]};
    endcase
  end

  // Encoding 3 is reserved and formats as two's complement
  always_comb begin
    unique case (i_enc)
      ENC_SIGN_MAG: o_code = sign ? ~magnitude : magnitude;
      ENC_OFFSET: o_code = offset;
      default: o_code = twos;
    endcase
  end

endmodule
