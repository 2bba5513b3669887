// Snapshot readback on ID 3, delivered as groups of four samples
//
// Read bursts are issued only against room in the read buffer, so read data
// is always taken and up to 128 beats can be outstanding. The ninth beat of
// every group of 64 samples holds their blank flags and goes to a small flag
// queue, and the sample beats of a group wait at the buffer head until it
// has arrived. Each sample beat leaves as two groups of four samples with a
// mask of the unflagged samples inside the snapshot, and once the snapshot
// is used up we send empty groups until the run ends.
module jsh_acq_readback
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic                  i_run,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic [ CAP_LEN_W-1:0] i_len,

    // Read port
    output logic                      o_ar_valid,
    output axi_req_t                  o_ar,
    input  logic                      i_ar_ready,
    input  logic                      i_r_valid,
    input  logic     [AXI_DATA_W-1:0] i_r_data,
    input  logic                      i_r_last,
    input  logic     [           1:0] i_r_resp,
    output logic                      o_r_ready,

    // Groups
    output logic                    o_valid,
    output logic                    o_first,
    output sample_t [ACQ_LANES-1:0] o_samples,
    output logic    [ACQ_LANES-1:0] o_mask,
    output logic                    o_idle,
    output logic                    o_read_error
);

  localparam int BUFFER_BEATS = 128;
  localparam int BURST_BEATS = 16;
  localparam int BEAT_W = SNAP_BEAT_W;
  localparam int FLAG_DEPTH = 16;
  localparam int POS_W = $clog2(SNAP_GROUP_BEATS + 1);
  localparam int LANE_GROUPS_W = $clog2(SNAP_GROUP_SAMPLES / ACQ_LANES);
  localparam int GROUP_W = CAP_LEN_W - 2 + 1;
  localparam int COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int CREDIT_W = COUNT_W + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Ports open one cycle after reset
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Run bookkeeping
  logic     [AXI_ADDR_W-1:0] addr_r;
  logic     [ CAP_LEN_W-1:0] len_r;
  logic     [    BEAT_W-1:0] total_beats_r;
  logic     [   GROUP_W-1:0] data_groups_r;
  logic     [    BEAT_W-1:0] requested_r;
  logic     [  CREDIT_W-1:0] reserved_r;
  logic     [  CREDIT_W-1:0] outstanding_r;
  logic                      ar_valid_r;
  axi_req_t                  ar_r;
  logic                      ar_fire;
  logic                      ar_want;
  logic     [    BEAT_W-1:0] left;
  logic     [    BEAT_W-1:0] burst_beats;
  logic                      r_fire;
  logic                      buffer_pop;

  assign left = total_beats_r - requested_r;
  assign burst_beats = (left >= BEAT_W'(BURST_BEATS)) ? BEAT_W'(BURST_BEATS) : left;
  assign ar_want = i_run && !i_start && !ar_valid_r && (left != '0) &&
      (int'(reserved_r) + BURST_BEATS <= BUFFER_BEATS);
  assign ar_fire = ar_valid_r && i_ar_ready;
  assign r_fire = i_r_valid && o_r_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      len_r <= '0;
      total_beats_r <= '0;
      data_groups_r <= '0;
      requested_r <= '0;
      ar_valid_r <= 1'b0;
      ar_r <= '0;
    end else if (i_start) begin
      addr_r <= i_addr;
      len_r <= i_len;
      total_beats_r <= snapshot_beats(i_len);
      data_groups_r <= GROUP_W'({snapshot_groups(i_len), 4'b0000});
      requested_r <= '0;
    end else if (ar_want) begin
      ar_valid_r <= 1'b1;
      ar_r <= '{
          addr: addr_r + AXI_ADDR_W'({requested_r, 3'b000}),
          len: AXI_LEN_W'(burst_beats - 1'b1)
      };
      requested_r <= requested_r + burst_beats;
    end else if (ar_fire) begin
      ar_valid_r <= 1'b0;
    end
  end

  // Credits: beats requested and not yet popped from the buffer or the flag
  // queue
  logic flag_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      outstanding_r <= '0;
    end else begin
      reserved_r <= reserved_r + (ar_want ? CREDIT_W'(burst_beats) : '0) - CREDIT_W'(buffer_pop) -
          CREDIT_W'(flag_pop);
      outstanding_r <= outstanding_r + (ar_want ? CREDIT_W'(burst_beats) : '0) - CREDIT_W'(r_fire);
    end
  end

  assign o_ar_valid = i_rst_n && ar_valid_r;
  assign o_ar = ar_r;
  assign o_r_ready = live_r;

  // Sample beats to the read buffer, flag beats to the flag queue
  logic [POS_W-1:0] recv_pos_r;
  logic             recv_flag;

  assign recv_flag = (recv_pos_r == POS_W'(SNAP_GROUP_BEATS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recv_pos_r <= '0;
    end else if (i_start) begin
      recv_pos_r <= '0;
    end else if (r_fire) begin
      recv_pos_r <= recv_flag ? '0 : recv_pos_r + 1'b1;
    end
  end

  logic                              flag_valid;
  logic [    SNAP_GROUP_SAMPLES-1:0] flag_data;
  logic                              flag_ready;
  logic [$clog2(FLAG_DEPTH + 1)-1:0] flag_count;

  jsh_sync_fifo #(
      .DEPTH(FLAG_DEPTH),
      .WIDTH(SNAP_GROUP_SAMPLES)
  ) u_flags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_fire && recv_flag),
      .i_data (i_r_data[SNAP_GROUP_SAMPLES-1:0]),
      .o_ready(flag_ready),
      .o_valid(flag_valid),
      .o_data (flag_data),
      .i_ready(flag_pop),
      .o_count(flag_count)
  );

  // Read buffer
  logic                  buffer_valid;
  logic [AXI_DATA_W-1:0] buffer_data;
  logic                  buffer_ready;
  logic [   COUNT_W-1:0] buffer_count;

  jsh_sync_fifo #(
      .DEPTH  (BUFFER_BEATS),
      .WIDTH  (AXI_DATA_W),
      .USE_RAM(1'b1)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_fire && !recv_flag),
      .i_data (i_r_data),
      .o_ready(buffer_ready),
      .o_valid(buffer_valid),
      .o_data (buffer_data),
      .i_ready(buffer_pop),
      .o_count(buffer_count)
  );

  // Groups: two per beat, then empty groups past the snapshot
  logic [GROUP_W-1:0] group_r;
  logic [GROUP_W-1:0] data_groups;
  logic high_r;
  logic first_r;
  logic data_left;
  logic emit;
  logic [ACQ_LANES-1:0] mask;
  sample_t [ACQ_LANES-1:0] samples;

  assign data_groups = data_groups_r;
  assign data_left = (group_r < data_groups);
  assign emit = i_run && !i_start && (data_left ? buffer_valid && flag_valid : 1'b1);
  assign buffer_pop = buffer_valid && (emit ? (data_left && high_r) : !i_run);
  assign flag_pop = flag_valid && (emit ? (data_left && group_r[LANE_GROUPS_W-1:0] == '1) : !i_run);

  // A flagged sample leaves masked, which the mixer takes as the value 0
  always_comb begin
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      samples[lane] = data_left ?
          buffer_data[(int'(high_r) * ACQ_LANES + lane) * SAMPLE_W +: SAMPLE_W] : '0;
      mask[lane] = ({group_r, 2'(lane)} < (GROUP_W + 2)'(len_r)) &&
          !(data_left && flag_data[{group_r[LANE_GROUPS_W-1:0], 2'(lane)}]);
    end
  end

  logic                    valid_r;
  logic                    first_out_r;
  sample_t [ACQ_LANES-1:0] samples_r;
  logic    [ACQ_LANES-1:0] mask_r;
  logic                    error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      high_r <= 1'b0;
      first_r <= 1'b0;
      valid_r <= 1'b0;
      first_out_r <= 1'b0;
      samples_r <= '0;
      mask_r <= '0;
      error_r <= 1'b0;
    end else begin
      valid_r <= emit;
      first_out_r <= emit && first_r;
      error_r <= r_fire && (i_r_resp != RESP_OKAY);
      if (emit) begin
        samples_r <= samples;
        mask_r <= mask;
      end
      if (i_start) begin
        group_r <= '0;
        high_r  <= 1'b0;
        first_r <= 1'b1;
      end else if (emit) begin
        group_r <= group_r + 1'b1;
        high_r  <= !high_r;
        first_r <= 1'b0;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_first = first_out_r;
  assign o_samples = samples_r;
  assign o_mask = mask_r;
  assign o_read_error = error_r;
  assign o_idle = !ar_valid_r && (outstanding_r == '0) && !buffer_valid && (buffer_count == '0) &&
      !flag_valid && (flag_count == '0) && (reserved_r == '0);

  // The last flag is implied by the burst length
  logic unused_last;
  assign unused_last = i_r_last;

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ));

  a_read_has_room :
  assert property (@(posedge i_clk) disable iff (!reset_done) r_fire |-> (recv_flag ? flag_ready : buffer_ready));

  a_group_in_step :
  assert property (@(posedge i_clk) disable iff (!reset_done) flag_pop && emit |-> buffer_pop);

  a_read_expected :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_r_valid |-> (outstanding_r != '0));

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!reset_done) int'(reserved_r) <= BUFFER_BEATS);

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!reset_done)
    o_ar_valid |-> (int'(o_ar.addr[11:0]) + 8 * (int'(o_ar.len) + 1) <= 4096));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_start |-> o_idle);

  a_quiet_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_ar_valid && !o_r_ready);
`endif

endmodule
