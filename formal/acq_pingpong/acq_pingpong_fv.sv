// Acquisition front with its baseband RAM against a correlator that follows the slot contract
module acq_pingpong_fv
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic clk,

    // Correlator
    input logic                slot_ready,
    input logic                slot_release,
    input logic                request,
    input logic [ACQ_MS_W-1:0] request_block,
    input logic                request_rotate,
    input logic                corr_done,
    input logic                corr_error,

    // Search command and the front's datapath
    input logic                 search_go,
    input logic [ ACQ_MS_W-1:0] search_ms,
    input logic [NUM_SLOTS-1:0] search_mask,
    input logic                 readback_idle,
    input logic                 read_error,
    input logic                 mixer_busy,
    input logic                 resampler_busy,
    input logic                 write_valid,
    input logic [BB_ADDR_W-1:0] write_index,
    input logic                 fill_done
);

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic corr_start;
  logic slot_valid;
  acq_slot_t slot;
  acq_bb_req_t bb_req;
  logic bb_req_ready;
  logic bb_valid;
  logic bb_last;

  assign bb_req = '{half: dut.held_half_r, block: request_block, rotate: request_rotate};

  jsh_acq_front dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg_req     ('0),
      .o_reg_rsp     (),
      .i_tap_valid   ('0),
      .i_tap_sample  ('0),
      .i_tap_index   ('0),
      .i_tap_flag    ('0),
      .i_sample_index('0),
      .i_timebase_gen('0),
      .i_slot_cfg    ('0),
      .o_aw_valid    (),
      .o_aw          (),
      .i_aw_ready    (1'b0),
      .o_w_valid     (),
      .o_w_data      (),
      .o_w_last      (),
      .i_w_ready     (1'b0),
      .i_b_valid     (1'b0),
      .i_b_resp      ('0),
      .o_ar_valid    (),
      .o_ar          (),
      .i_ar_ready    (1'b0),
      .i_r_valid     (1'b0),
      .i_r_data      ('0),
      .i_r_last      (1'b0),
      .i_r_resp      ('0),
      .o_r_ready     (),
      .o_corr_start  (corr_start),
      .o_corr_cfg    (),
      .i_corr_done   (corr_done),
      .i_corr_error  (corr_error),
      .o_slot_valid  (slot_valid),
      .o_slot        (slot),
      .i_slot_ready  (slot_ready),
      .i_slot_release(slot_release),
      .i_bb_req_valid(request),
      .i_bb_req      (bb_req),
      .o_bb_req_ready(bb_req_ready),
      .o_bb_valid    (bb_valid),
      .o_bb_sample   (),
      .o_bb_last     (bb_last),
      .o_irq_done    (),
      .o_irq_error   ()
  );

  // Blocks asked for and not yet streamed to their last sample
  logic [2:0] outstanding_r;
  logic request_r;
  logic [ACQ_MS_W-1:0] request_block_r;
  logic request_taken_r;
  logic checking = 1'b0;
  logic last_taken_r;
  logic stopped_r;

  always_ff @(posedge clk) begin
    checking <= rst_n;
    request_r <= request;
    request_block_r <= request_block;
    request_taken_r <= request && bb_req_ready;
    if (!rst_n || corr_start) begin
      stopped_r <= 1'b0;
    end else if (corr_error) begin
      stopped_r <= 1'b1;
    end
    if (!rst_n || corr_start) begin
      last_taken_r <= 1'b0;
    end else if (slot_valid && slot_ready && slot.last) begin
      last_taken_r <= 1'b1;
    end
    if (!rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + 3'(request && bb_req_ready) - 3'(bb_valid && bb_last);
    end
  end

  // Correlator contract: it asks for blocks of the slot it holds, inside the slot, holding each
  // request until taken, takes a slot only once the last is released, releases a slot or ends
  // the search only once every block it asked for has streamed, is done only after the last
  // slot, and asks for nothing after an error
  m_request_of_held_slot :
  assume property (@(posedge clk) !request || (dut.held_r && int'(request_block) < int'(dut.ready_r.num_blocks)));
  m_request_held :
  assume property (@(posedge clk) !checking || !request_r || request_taken_r ||
                   (request && request_block == request_block_r));
  m_take_after_release :
  assume property (@(posedge clk) !(slot_valid && slot_ready) || !dut.held_r || slot_release);
  m_release_when_streamed :
  assume property (@(posedge clk) !slot_release || (dut.held_r && outstanding_r == '0 && !request));
  m_quiet_after_error :
  assume property (@(posedge clk) !stopped_r || !request);
  m_done_after_last :
  assume property (@(posedge clk) !corr_done || (last_taken_r && !dut.held_r && !corr_start));
  m_end_when_streamed :
  assume property (@(posedge clk) !(corr_done || corr_error) || (outstanding_r == '0 && !request));

  // Resampler contract: it writes the slot being filled, inside its length
  m_write_in_fill :
  assume property (@(posedge clk) !(write_valid || fill_done) || dut.fill_active_r);
  m_write_in_range :
  assume property (@(posedge clk) !write_valid || int'(write_index) < int'(dut.fill_r.num_blocks) * FFT_N);

  // A half is never read while it is filled, and no RAM half is written and read in one cycle
  a_fill_half_unread :
  assert property (@(posedge clk) !rst_n || !(dut.fill_active_r && dut.u_bb_ram.active_r &&
                   dut.u_bb_ram.cur_r.half == dut.fill_r.half));
  a_no_collision :
  assert property (@(posedge clk) !rst_n || !(dut.u_bb_ram.wr_en_r && dut.u_bb_ram.active_r &&
                   dut.u_bb_ram.wr_ram_r == dut.u_bb_ram.rd_ram));

  // Reachability: a block streamed from one half while the other is filled
  c_overlap :
  cover property (@(posedge clk) rst_n && dut.fill_active_r && dut.u_bb_ram.active_r);

`ifdef JSH_FV_FFT_LOG2
  // Short block only: every block exactly FFT_N samples long
  logic [FFT_LOG2:0] samples_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_r <= '0;
    end else if (bb_valid) begin
      samples_r <= bb_last ? '0 : samples_r + 1'b1;
    end
  end

  a_block_length :
  assert property (@(posedge clk) !rst_n || !bb_valid || (bb_last == (int'(samples_r) == FFT_N - 1)));

  // Reachability: a block ending during a fill, and a held slot that streams two whole
  // blocks, is released and has its half filled again
  logic [1:0] held_blocks_r;
  logic released_r;
  logic released_half_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_blocks_r <= '0;
      released_r <= 1'b0;
      released_half_r <= 1'b0;
    end else begin
      if (slot_valid && slot_ready) begin
        held_blocks_r <= '0;
      end else if (bb_valid && bb_last && held_blocks_r != 2'd2) begin
        held_blocks_r <= held_blocks_r + 1'b1;
      end
      if (slot_release && held_blocks_r == 2'd2) begin
        released_r <= 1'b1;
        released_half_r <= dut.held_half_r;
      end
    end
  end

  c_block_end_in_fill :
  cover property (@(posedge clk) rst_n && bb_valid && bb_last && dut.fill_active_r);
  c_refill :
  cover property (@(posedge clk) rst_n && released_r && dut.fill_start && dut.next_half_r == released_half_r);
`endif

endmodule
