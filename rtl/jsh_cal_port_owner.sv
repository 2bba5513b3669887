// Shared request port: the owner holds it from the grant until the answer
module jsh_cal_port_owner #(
    parameter int  REQUESTERS = 2,
    parameter type T          = logic
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    // Requesters, each holding its request until it is answered
    input logic [REQUESTERS-1:0] i_request,
    input T                      i_data   [REQUESTERS],

    // Shared port
    output logic                  o_valid,
    output T                      o_data,
    input  logic                  i_done,
    output logic [REQUESTERS-1:0] o_done_to
);

  logic [REQUESTERS-1:0] owner_r;

  // The lowest requester wins a free port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= '0;
    end else if (owner_r == '0) begin
      for (int requester = REQUESTERS - 1; requester >= 0; requester--) begin
        if (i_request[requester] && i_live) begin
          owner_r <= REQUESTERS'(1) << requester;
        end
      end
    end else if (i_done) begin
      owner_r <= '0;
    end
  end

  always_comb begin
    o_valid = 1'b0;
    o_data  = '0;
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      if (owner_r[requester]) begin
        o_valid = i_request[requester];
        o_data  = i_data[requester];
      end
    end
  end

  assign o_done_to = i_done ? owner_r : '0;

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

  property p_one_owner;
    @(posedge i_clk) disable iff (!reset_done) $onehot0(
        owner_r
    );
  endproperty
  a_one_owner :
  assert property (p_one_owner);

  property p_done_owned;
    @(posedge i_clk) disable iff (!reset_done) i_done |-> o_valid;
  endproperty
  a_done_owned :
  assert property (p_done_owned);

  // The owner keeps the port until its answer (formal/cal_port_owner)
  a_owner_kept :
  assert property (@(posedge i_clk) disable iff (!past_valid)
    owner_r != '0 && !i_done |=> owner_r == $past(
      owner_r
  ));
`endif

endmodule
