// Round-robin pick of the lane scheduler
//
// The pick is the lowest request above the last one taken, else the lowest.
// The mask holds the channels above the last one taken. The requests go twice
// into one word, masked below, and the lowest set bit of that word is the
// pick. The bits above it give the next mask. We find it in groups of eight
// with a look-ahead over the groups, because a search over the whole word, as
// a loop or as v & -v, came out as a ripple of some 40 gates and the latest
// path of the scheduler.
module jsh_sched_rr
  import jsh_pkg::*;
#(
    parameter int NUM_CH = NUM_CHANNELS
) (
    input  logic [NUM_CH-1:0] i_request,
    input  logic [NUM_CH-1:0] i_mask,
    output logic [NUM_CH-1:0] o_select,
    output logic [NUM_CH-1:0] o_above
);

  localparam int RR_GROUP = 8;
  localparam int RR_GROUPS = (2 * NUM_CH + RR_GROUP - 1) / RR_GROUP;
  localparam int RR_W = RR_GROUPS * RR_GROUP;

  typedef struct packed {
    logic [NUM_CH-1:0] select;
    logic [NUM_CH-1:0] above;
  } pick_t;

  function automatic pick_t round_robin(input logic [NUM_CH-1:0] request,
                                        input logic [NUM_CH-1:0] mask);
    logic [RR_W-1:0] doubled;
    logic [RR_GROUPS-1:0] group_any;
    logic [RR_GROUPS-1:0] group_below;
    // Padding above twice the channel count never holds a request.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RR_W-1:0] lowest;
    logic [RR_W-1:0] higher;
    /* verilator lint_on UNUSEDSIGNAL */
    logic seen;
    pick_t result;
    doubled = RR_W'({request, request & mask});
    for (int group = 0; group < RR_GROUPS; group++) begin
      group_any[group] = |doubled[group*RR_GROUP+:RR_GROUP];
    end
    group_below[0] = 1'b0;
    for (int group = 1; group < RR_GROUPS; group++) begin
      group_below[group] = group_below[group-1] || group_any[group-1];
    end
    for (int group = 0; group < RR_GROUPS; group++) begin
      seen = 1'b0;
      for (int position = group * RR_GROUP; position < (group + 1) * RR_GROUP; position++) begin
        lowest[position] = doubled[position] && !seen && !group_below[group];
        higher[position] = seen || group_below[group];
        seen = seen || doubled[position];
      end
    end
    result.select = lowest[NUM_CH-1:0] | lowest[2*NUM_CH-1:NUM_CH];
    result.above  = (|(request & mask)) ? higher[NUM_CH-1:0] : higher[2*NUM_CH-1:NUM_CH];
    return result;
  endfunction

  always_comb begin
    {o_select, o_above} = round_robin(i_request, i_mask);
  end

endmodule
