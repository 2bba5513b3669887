// Calibration port owner with three requesters that hold their requests
module cal_port_owner_fv (
    input logic       clk,
    input logic       live,
    input logic [2:0] request,
    input logic [3:0] data_0,
    input logic [3:0] data_1,
    input logic [3:0] data_2,
    input logic       done
);

  localparam int REQUESTERS = 3;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic [3:0] data[REQUESTERS];
  logic port_valid;
  logic [3:0] port_data;
  logic [REQUESTERS-1:0] done_to;

  assign data[0] = data_0;
  assign data[1] = data_1;
  assign data[2] = data_2;

  jsh_cal_port_owner #(
      .REQUESTERS(REQUESTERS),
      .T         (logic [3:0])
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_live   (live),
      .i_request(request),
      .i_data   (data),
      .o_valid  (port_valid),
      .o_data   (port_data),
      .i_done   (done),
      .o_done_to(done_to)
  );

  // Requesters hold a request until it is answered, and the port answers a valid request only
  logic [REQUESTERS-1:0] request_r;
  logic [REQUESTERS-1:0] done_to_r;
  logic [REQUESTERS-1:0] owner_r;
  logic done_r;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    request_r <= request;
    done_to_r <= done_to;
    owner_r   <= dut.owner_r;
    done_r    <= done;
    checking  <= rst_n;
  end

  m_request_held :
  assume property (@(posedge clk) !checking || ((request_r & ~done_to_r & ~request) == '0));
  m_done_valid :
  assume property (@(posedge clk) !done || port_valid);

  // One owner at a time, and it keeps the port until its answer
  a_one_owner :
  assert property (@(posedge clk) !rst_n || ((dut.owner_r & (dut.owner_r - 1'b1)) == '0));
  a_owner_kept :
  assert property (@(posedge clk) !checking || owner_r == '0 || done_r || dut.owner_r == owner_r);

  // Reachability: requester 2 owns the port after requester 0 was answered
  logic answered_0 = 1'b0;
  always_ff @(posedge clk) if (done_to[0]) answered_0 <= 1'b1;

  c_handover :
  cover property (@(posedge clk) answered_0 && dut.owner_r[2]);

endmodule
