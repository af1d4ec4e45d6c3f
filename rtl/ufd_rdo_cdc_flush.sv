// Flush handshake of one side of the crossing FIFO. A reset raises the hold flag, which stops the
// other side at once. Out of reset the side requests a flush, the other side clears its pointer
// and acknowledges, and the requester clears its own pointer and withdraws. A side runs again
// after two edges in a row with no flag up on either side.
module ufd_rdo_cdc_flush (
    input  logic clk,
    input  logic rst_n,
    input  logic peer_hold,
    input  logic peer_request,
    input  logic peer_acknowledge,
    input  logic peer_pointer_zero,
    output logic hold,
    output logic request,
    output logic acknowledge,
    output logic clear,
    output logic flushing_next,
    output logic flushing
);

  // At power-up the other side's first reset edge can fall just before our first edge out of
  // reset, and two synchronizer stages then still hold power-up values. So the view is used from
  // the third edge after our reset ends.
  localparam int unsigned SETTLE_EDGES = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_EDGES + 1);

  logic [SETTLE_W-1:0] settle_q;
  logic                settled;
  logic                settled_q;
  logic                owed_q;
  logic                owed_d;
  logic                hold_q;
  logic                hold_d;
  logic                request_q;
  logic                request_d;
  logic                withdraw;
  logic                acknowledge_q;
  logic                acknowledge_d;
  logic                quiet;
  logic                quiet_q;
  logic                flushing_q;

  assign settled = (settle_q == SETTLE_W'(SETTLE_EDGES));

  // Own flush. The request flop has no reset, so a reset never cuts a request short, and a new
  // request goes up only into a low acknowledge. The request is known from the first settled
  // edge, and the hold covers it until then.
  assign withdraw = request_q && settled && peer_acknowledge;
  assign owed_d   = !rst_n || (owed_q && !withdraw);

  always_comb begin
    if (!rst_n) begin
      request_d = request_q;
    end else begin
      request_d = (owed_q && settled && !peer_acknowledge) || (request_q && !withdraw);
    end
  end

  // Hold stays up until the edge after the request has gone up out of reset, so the other side
  // never sees both down between them and never answers a request flop that still holds a
  // power-up value
  assign hold_d = !rst_n || (owed_d && !(settled_q && request_q));

  // Answer to the other side once its hold is down, held while its request stays up and then
  // until its pointer reads zero
  assign acknowledge_d = rst_n && settled &&
      ((peer_request && !peer_hold) ||
       (acknowledge_q && (peer_request || !peer_pointer_zero)));

  // The pointer may be cleared once the other side has stopped and asks for it or answers
  assign clear = settled && (peer_request || peer_acknowledge);

  // Two quiet edges in a row before running. Flags that change at one edge of the other side can
  // reach us one edge apart, so a single quiet edge may fall between two of them.
  assign quiet = settled && !owed_d && !acknowledge_d && !peer_hold && !peer_request &&
      !peer_acknowledge;
  assign flushing_next = !rst_n || !quiet || !quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
    settled_q     <= rst_n && settled;
    owed_q        <= owed_d;
    hold_q        <= hold_d;
    request_q     <= request_d;
    acknowledge_q <= acknowledge_d;
    quiet_q       <= rst_n && quiet;
    flushing_q    <= flushing_next;
  end

  assign hold        = hold_q;
  assign request     = request_q;
  assign acknowledge = acknowledge_q;
  assign flushing    = flushing_q;

endmodule
