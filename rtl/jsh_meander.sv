// Meander and time-mark unit
//
// Events from the loop processor are taken one at a time. The channel's state
// is read from a RAM, a dump runs a fixed schedule of steps in the sync and
// symbol modules, and the state is written back before the event leaves with
// its annotation. A sync decision sends the loop processor its switch and a
// complete symbol goes to the symbol FIFO in the same cycle. A channel whose
// phase the histogram contradicts, or whose string stays unlocked too long,
// returns to bit sync and switches the loop back to 1 ms windows.
module jsh_meander
  import jsh_pkg::*;
  import jsh_mtm_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  reg_req_t     i_reg_req,
    output reg_rsp_t     o_reg_rsp,
    input  logic         i_cev_valid,
    input  chain_event_t i_cev,
    output logic         o_cev_ready,
    output logic         o_cev_valid,
    output chain_event_t o_cev,
    input  logic         i_cev_ready,
    output logic         o_sym_valid,
    output sym_switch_t  o_sym,
    output logic         o_irq_overflow
);

  localparam int CH_BITS = $clog2(NUM_CHANNELS);
  localparam int STEP_W = 5;
  localparam logic [STEP_W-1:0] LAST_STEP = 18;

  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_READ,
    SQ_STEPS,
    SQ_WRITE,
    SQ_EMIT
  } seq_e;

  // Channel flags, generations and status
  logic [NUM_CHANNELS-1:0] running_r;
  gen_t gen_r[NUM_CHANNELS];
  mtm_status_t [NUM_CHANNELS-1:0] status_r;

  // Incoming event check
  logic [NUM_CHANNELS-1:0] in_hot;
  logic in_running;
  gen_t in_gen;
  logic in_current;
  logic take;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      in_hot[c] = CH_W'(c) == i_cev.ev.ch;
    end
  end

  always_comb begin
    in_gen = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      in_gen = in_gen | (gen_r[c] & {GEN_W{in_hot[c]}});
    end
  end

  assign in_running = |(running_r & in_hot);
  assign in_current = (|in_hot) &&
      (i_cev.ev.kind == EV_START || (in_running && in_gen == i_cev.ev.gen));

  // Sequencer
  seq_e state_r;
  logic [STEP_W-1:0] step_r;
  chain_event_t ev_r;
  mtm_state_t st_r;
  mtm_state_t ram_rdata;
  mtm_state_t st_new;
  mtm_ann_t ann;
  logic [CH_BITS-1:0] ev_ch;
  logic is_dump;
  logic tracks;
  logic run;
  corr_acc_t acc;

  assign o_cev_ready = (state_r == SQ_IDLE);
  assign take = i_cev_valid && o_cev_ready;
  assign ev_ch = CH_BITS'(ev_r.ev.ch);
  assign acc = corr_acc_t'(ev_r.ev.payload);
  assign is_dump = ev_r.ev.kind == EV_DUMP;
  assign tracks = is_dump && !st_r.passive && ev_r.loop.state != TRK_LOST;
  assign run = (state_r == SQ_READ || state_r == SQ_STEPS) && is_dump;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SQ_IDLE;
    end else begin
      case (state_r)
        SQ_IDLE: begin
          if (take && in_current) begin
            state_r <= SQ_READ;
          end
        end
        SQ_READ:  state_r <= is_dump ? SQ_STEPS : SQ_WRITE;
        SQ_STEPS: begin
          if (step_r == LAST_STEP) begin
            state_r <= SQ_WRITE;
          end
        end
        SQ_WRITE: state_r <= SQ_EMIT;
        SQ_EMIT: begin
          if (i_cev_ready) begin
            state_r <= SQ_IDLE;
          end
        end
        default:  state_r <= SQ_IDLE;
      endcase
    end
  end

  // Step 0 is the read cycle, so the count runs from the take on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == SQ_IDLE) begin
      step_r <= '0;
    end else if (step_r != '1) begin
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      ev_r <= i_cev;
    end
    if (state_r == SQ_READ) begin
      st_r <= ram_rdata;
    end
  end

  // Channel state RAM
  logic ram_we;

  assign ram_we = state_r == SQ_WRITE && ev_r.ev.kind != EV_LATCH;

  jsh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(mtm_state_t))
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ev_ch),
      .i_wdata(st_new),
      .i_re   (take),
      .i_raddr(CH_BITS'(i_cev.ev.ch)),
      .o_rdata(ram_rdata)
  );

  // Sync and symbols
  mtm_cfg_t cfg;
  phase_idx_t residue;
  logic sync_prev_valid;
  logic signed [NORM_W-1:0] sync_prev_i;
  logic signed [NORM_W-1:0] sync_prev_q;
  hist_t [NUM_PHASES-1:0] sync_hist;
  hist_t sync_compared;
  logic [WRAP_W-1:0] sync_wraps;
  logic sync_epoch_high;
  logic declare;
  logic confirm;
  logic contradict;
  phase_idx_t sync_phase;
  logic [EPOCH_W-1:0] switch_epoch;

  // The state register is loaded at the end of step 0, so the modules read
  // the event only in step 0 and the state from step 1 on.
  jsh_mtm_sync #(
      .STEP_W(STEP_W)
  ) u_sync (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_step        (step_r),
      .i_prompt_i    (acc.p_i),
      .i_prompt_q    (acc.p_q),
      .i_epoch       (ev_r.ev.epoch),
      .i_coasted     (ev_r.loop.coasted),
      .i_state       (st_r),
      .i_cfg         (cfg),
      .o_residue     (residue),
      .o_prev_valid  (sync_prev_valid),
      .o_prev_i      (sync_prev_i),
      .o_prev_q      (sync_prev_q),
      .o_hist        (sync_hist),
      .o_compared    (sync_compared),
      .o_wraps       (sync_wraps),
      .o_epoch_high  (sync_epoch_high),
      .o_declare     (declare),
      .o_confirm     (confirm),
      .o_contradict  (contradict),
      .o_phase       (sync_phase),
      .o_switch_epoch(switch_epoch)
  );

  mtm_state_t sym_state;
  logic symbol_complete;
  logic accepted;
  logic limit;
  sym_entry_t entry;

  jsh_mtm_symbol #(
      .STEP_W(STEP_W)
  ) u_symbol (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_step        (step_r),
      .i_prompt_i    (acc.p_i),
      .i_epoch       (ev_r.ev.epoch),
      .i_coasted     (ev_r.loop.coasted),
      .i_phase_lock  (ev_r.loop.phase_lock),
      .i_residue     (residue),
      .i_state       (st_r),
      .i_cfg         (cfg),
      .o_open        (sym_state.open),
      .o_sum         (sym_state.sum),
      .o_index       (sym_state.index),
      .o_last_symbol (sym_state.last_symbol),
      .o_viol        (sym_state.viol),
      .o_shift       (sym_state.shift),
      .o_fill        (sym_state.fill),
      .o_polarity    (sym_state.polarity),
      .o_candidate   (sym_state.candidate),
      .o_lock        (sym_state.lock),
      .o_expect_epoch(sym_state.expect_epoch),
      .o_miss        (sym_state.miss),
      .o_strings     (sym_state.strings),
      .o_phase_lock  (sym_state.phase_lock),
      .o_unlocked    (sym_state.unlocked),
      .o_limit       (limit),
      .o_complete    (symbol_complete),
      .o_accepted    (accepted),
      .o_entry       (entry)
  );

  assign sym_state.passive = st_r.passive;
  assign sym_state.wraps = sync_wraps;
  assign sym_state.epoch_high = sync_epoch_high;
  assign sym_state.prev_valid = sync_prev_valid;
  assign sym_state.prev_i = sync_prev_i;
  assign sym_state.prev_q = sync_prev_q;
  assign sym_state.hist = confirm ? '0 : sync_hist;
  assign sym_state.compared = confirm ? '0 : sync_compared;
  assign sym_state.sync = st_r.sync;
  assign sym_state.phase = st_r.phase;
  assign sym_state.returns = st_r.returns;
  assign sym_state.return_cause = st_r.return_cause;

  // New state
  logic sync_dump;
  logic in_sync;
  logic returning;
  logic passive_start;
  logic use_symbol;
  mtm_state_t return_state;

  assign sync_dump = tracks && !st_r.sync;
  assign in_sync = tracks && st_r.sync;
  assign use_symbol = in_sync && !contradict;
  assign returning = in_sync && (contradict || limit);
  assign passive_start = ev_r.ev.mode == MODE_CAL;

  always_comb begin
    return_state = '0;
    return_state.wraps = sync_wraps;
    return_state.epoch_high = sync_epoch_high;
    return_state.prev_valid = sync_prev_valid;
    return_state.prev_i = sync_prev_i;
    return_state.prev_q = sync_prev_q;
    return_state.strings = st_r.strings;
    return_state.returns = (st_r.returns == '1) ? st_r.returns : st_r.returns + 1'b1;
    return_state.return_cause = !contradict;
  end

  always_comb begin
    st_new = st_r;
    case (ev_r.ev.kind)
      EV_START: begin
        st_new = '0;
        st_new.passive = passive_start;
      end
      EV_STOP: st_new = '0;
      EV_DUMP: begin
        if (!st_r.passive && ev_r.loop.state == TRK_LOST) begin
          st_new = '0;
        end else if (sync_dump) begin
          st_new.wraps = sync_wraps;
          st_new.epoch_high = sync_epoch_high;
          st_new.prev_valid = sync_prev_valid;
          st_new.prev_i = sync_prev_i;
          st_new.prev_q = sync_prev_q;
          st_new.hist = declare ? '0 : sync_hist;
          st_new.compared = declare ? '0 : sync_compared;
          st_new.sync = declare;
          st_new.phase = declare ? sync_phase : st_r.phase;
        end else if (returning) begin
          st_new = return_state;
        end else if (tracks) begin
          st_new = sym_state;
        end
      end
      default: st_new = st_r;
    endcase
  end

  // Annotation after the event, and for a stop the state it leaves
  logic ann_passive;
  logic ann_sync;
  logic ann_lock;
  logic ann_polarity;
  logic [EPOCH_W-1:0] ann_strings;

  assign ann_passive = (ev_r.ev.kind == EV_STOP) ? st_r.passive : st_new.passive;
  assign ann_sync = (ev_r.ev.kind == EV_STOP) ? st_r.sync : st_new.sync;
  assign ann_lock = (ev_r.ev.kind == EV_STOP) ? st_r.lock : st_new.lock;
  assign ann_polarity = (ev_r.ev.kind == EV_STOP) ? st_r.polarity : st_new.polarity;
  assign ann_strings = (ev_r.ev.kind == EV_STOP) ? st_r.strings : st_new.strings;

  always_comb begin
    ann = '0;
    if (ev_r.ev.kind != EV_START && !ann_passive) begin
      ann.symbol_sync = ann_sync;
      ann.string_lock = ann_lock;
      ann.polarity = ann_polarity;
      ann.string_epoch_count = ann_strings;
      ann.string_epoch = use_symbol && accepted;
    end
  end

  // Output, switch, FIFO and flags. Channel flags are written through a
  // decoded channel, because an index could pass the end of 48 or 14 entries.
  logic [NUM_CHANNELS-1:0] ev_hot;
  mtm_status_t status_new;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ev_hot[c] = CH_BITS'(c) == ev_ch;
    end
  end

  assign status_new = '{
          return_cause: st_new.return_cause,
          returns: st_new.returns,
          phase: st_new.sync ? st_new.phase : '0,
          candidate: st_new.candidate,
          polarity: st_new.polarity,
          lock: st_new.lock,
          sync: st_new.sync
      };

  chain_event_t out_r;
  logic out_valid_r;
  logic sym_valid_r;
  sym_switch_t sym_r;
  logic push_r;
  sym_entry_t push_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      sym_valid_r <= 1'b0;
      push_r      <= 1'b0;
      running_r   <= '0;
      status_r    <= '0;
    end else begin
      sym_valid_r <= 1'b0;
      push_r <= 1'b0;
      if (out_valid_r && i_cev_ready) begin
        out_valid_r <= 1'b0;
      end
      if (state_r == SQ_WRITE) begin
        out_valid_r <= 1'b1;
        sym_valid_r <= (sync_dump && declare) || returning;
        push_r <= use_symbol && symbol_complete;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (ev_hot[c]) begin
            if (ev_r.ev.kind == EV_START || ev_r.ev.kind == EV_STOP) begin
              running_r[c] <= ev_r.ev.kind == EV_START;
            end
            status_r[c] <= status_new;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SQ_WRITE) begin
      out_r.ev <= ev_r.ev;
      out_r.loop <= ev_r.loop;
      out_r.mtm <= ann;
      sym_r <= '{
          ch: ev_r.ev.ch,
          gen: ev_r.ev.gen,
          epoch: switch_epoch,
          coh_ms: returning ? 4'd1 : cfg.coh[ev_r.ev.profile],
          sync: !returning
      };
      push_entry_r <= entry;
      push_entry_r.ch <= ev_r.ev.ch;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ev_hot[c] && ev_r.ev.kind == EV_START) begin
          gen_r[c] <= ev_r.ev.gen;
        end
      end
    end
  end

  assign o_cev_valid = out_valid_r;
  assign o_cev = out_r;
  assign o_sym_valid = sym_valid_r;
  assign o_sym = sym_r;

  // Registers and symbol FIFO
  jsh_mtm_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (i_reg_req),
      .o_reg_rsp     (o_reg_rsp),
      .o_cfg         (cfg),
      .i_any_running (|running_r),
      .i_status      (status_r),
      .i_push        (push_r),
      .i_entry       (push_entry_r),
      .o_irq_overflow(o_irq_overflow)
  );

  // Unused fields of the state and event
  logic unused_fields;
  assign unused_fields = ^{st_r.miss, acc.e_i, acc.e_q, acc.l_i, acc.l_q, acc.n_i, acc.n_q,
                           acc.h_i, acc.h_q, ev_r.mtm};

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

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_cev_valid && !i_cev_ready |=> o_cev_valid && $stable(
      o_cev
  ));

  a_take_only_idle :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      i_cev_valid && o_cev_ready |-> !o_cev_valid);

  a_in_stable :
  assume property (@(posedge i_clk) disable iff (!past_valid)
      i_cev_valid && !o_cev_ready |=> i_cev_valid && $stable(
      i_cev
  ));

  a_sequence_budget :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      state_r == SQ_READ |-> ##[1:40] state_r == SQ_EMIT);

  a_switch_from_dump :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_sym_valid |-> o_cev_valid && o_cev.ev.kind == EV_DUMP && o_cev.mtm.symbol_sync == o_sym.sync);

  a_string_needs_sync :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_cev_valid && o_cev.mtm.string_epoch |-> o_cev.mtm.symbol_sync);
`endif

endmodule
