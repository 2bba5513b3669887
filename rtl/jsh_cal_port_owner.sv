// Owner of a shared request port, held from the grant until the answer
module jsh_cal_port_owner #(
    parameter int REQUESTERS = 2
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_live,
    input  logic [REQUESTERS-1:0] i_request,
    input  logic                  i_done,
    output logic [REQUESTERS-1:0] o_owner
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

  assign o_owner = owner_r;

  // Assertions
`ifndef SYNTHESIS
  property p_one_owner;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        owner_r
    );
  endproperty
  a_one_owner :
  assert property (p_one_owner);

  property p_done_owned;
    @(posedge i_clk) disable iff (!i_rst_n) i_done |-> (owner_r & i_request) != '0;
  endproperty
  a_done_owned :
  assert property (p_done_owned);
`endif

endmodule
