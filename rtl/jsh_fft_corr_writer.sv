// Result writer of the FFT correlator. It holds one slot record and writes it
// as an 8-beat burst, with at most two bursts waiting for their response. After
// an error response it finishes the bursts whose address was taken and drops
// any record not yet started.
module jsh_fft_corr_writer
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic           [AXI_ADDR_W-1:0] i_result_base,
    input  logic                            i_record_valid,
    input  result_record_t                  i_record,
    output logic                            o_record_ready,
    output logic                            o_record_gone,
    output logic                            o_done,
    output logic                            o_error,
    output logic                            o_idle,
    output logic                            o_aw_valid,
    output axi_req_t                        o_aw,
    input  logic                            i_aw_ready,
    output logic                            o_w_valid,
    output logic           [AXI_DATA_W-1:0] o_w_data,
    output logic                            o_w_last,
    input  logic                            i_w_ready,
    input  logic                            i_b_valid,
    input  logic           [           1:0] i_b_resp
);

  localparam int BEAT_W = $clog2(RECORD_WORDS);
  localparam int OUT_W = 2;
  localparam int MAX_OUTSTANDING = 2;
  localparam int BASE_W = AXI_ADDR_W - RECORD_BYTES_LOG2;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                                    held_r;
  logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] words_r;
  logic                                    record_last_r;
  logic                                    aw_valid_r;
  logic                                    address_taken_r;
  logic [      BEAT_W-1:0]                 beat_r;
  logic [       OUT_W-1:0]                 outstanding_r;
  logic                                    error_r;
  logic                                    last_sent_r;
  logic                                    done_r;
  logic                                    aw_fire;
  logic                                    w_fire;
  logic                                    final_beat;
  logic                                    b_error;
  logic                                    discard;
  logic [      BASE_W-1:0]                 record_base;

  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire = o_w_valid && i_w_ready;
  assign final_beat = (beat_r == BEAT_W'(RECORD_WORDS - 1));
  assign b_error = i_b_valid && (i_b_resp != RESP_OKAY);
  assign discard = held_r && error_r && !aw_valid_r && !address_taken_r;
  assign o_record_ready = !held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      held_r <= 1'b0;
      aw_valid_r <= 1'b0;
      address_taken_r <= 1'b0;
      beat_r <= '0;
      outstanding_r <= '0;
      error_r <= 1'b0;
      last_sent_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      if (i_record_valid && !held_r) begin
        held_r <= 1'b1;
      end else if ((w_fire && final_beat) || discard) begin
        held_r <= 1'b0;
      end

      if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end else if (held_r && !aw_valid_r && !address_taken_r && !error_r &&
                   (outstanding_r < OUT_W'(MAX_OUTSTANDING))) begin
        aw_valid_r <= 1'b1;
      end

      if (aw_fire) begin
        address_taken_r <= 1'b1;
      end else if (w_fire && final_beat) begin
        address_taken_r <= 1'b0;
      end

      if (w_fire) begin
        beat_r <= final_beat ? '0 : beat_r + 1'b1;
      end

      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(i_b_valid);

      if (b_error) begin
        error_r <= 1'b1;
      end

      if (w_fire && final_beat && record_last_r) begin
        last_sent_r <= 1'b1;
      end

      done_r <= last_sent_r && !error_r && i_b_valid && !b_error && (outstanding_r == OUT_W'(1));
    end
  end

  // Record and its 64-byte aligned address, formed when the record is taken
  logic unused_base;
  logic [BASE_W-1:0] record_base_r;

  assign unused_base = ^i_result_base[RECORD_BYTES_LOG2-1:0];
  assign record_base = i_result_base[AXI_ADDR_W-1:RECORD_BYTES_LOG2] + BASE_W'(i_record.slot);

  always_ff @(posedge i_clk) begin
    if (i_record_valid && !held_r) begin
      words_r <= i_record.words;
      record_last_r <= i_record.search_last;
      record_base_r <= record_base;
    end
  end

  assign o_aw_valid = i_rst_n && aw_valid_r;
  assign o_aw.addr = {record_base_r, RECORD_BYTES_LOG2'(0)};
  assign o_aw.len = AXI_LEN_W'(RECORD_WORDS - 1);
  assign o_w_valid = i_rst_n && address_taken_r;
  assign o_w_data = words_r[beat_r];
  assign o_w_last = final_beat;
  assign o_record_gone = (w_fire && final_beat) || discard;
  assign o_done = done_r;
  assign o_error = error_r;
  assign o_idle = !held_r && !aw_valid_r && !address_taken_r && (outstanding_r == '0);

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  property p_aw_held;
    @(posedge i_clk) disable iff (!past_valid || i_clear) o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
        o_aw
    );
  endproperty
  a_aw_held :
  assert property (p_aw_held);

  property p_w_held;
    @(posedge i_clk) disable iff (!past_valid || i_clear) o_w_valid && !i_w_ready |=> o_w_valid && $stable(
        {o_w_data, o_w_last}
    );
  endproperty
  a_w_held :
  assert property (p_w_held);

  a_no_spare_response :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_b_valid |-> outstanding_r != '0);
  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!reset_done) outstanding_r <= OUT_W'(MAX_OUTSTANDING));
  a_record_taken_when_free :
  assert property (@(posedge i_clk) disable iff (!past_valid) i_record_valid && !o_record_ready |=> i_record_valid);
  a_no_clear_in_flight :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_clear |-> o_idle);
`endif

endmodule
