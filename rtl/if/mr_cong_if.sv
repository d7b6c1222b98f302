// ============================================================================
// mr_cong_if.sv : output metric out, every metric and field back
// ============================================================================

interface mr_cong_if;
  import mr_pkg::*;

  // this port's output metric, registered in mr_tx
  logic [METRIC_BITS-1:0]                  metric;

  // this port is up, so its metric counts for the field
  logic                                    up;

  // every output's metric as seen by this port's input, at most four cycles
  // after the event that changed it, wired in mr_top from the row bus of
  // mr_cong
  logic [  NUM_PORTS-1:0][METRIC_BITS-1:0] metrics;

  // congestion field for this port's credit messages
  logic [  CONG_BITS-1:0]                  field;

  // this output holds ordered packets of the bank that are granted and have
  // not left, registered in mr_tx
  logic [  NUM_BANKS-1:0]                  order_busy;

  // any output's order_busy of two cycles before, as seen by this input
  logic [  NUM_BANKS-1:0]                  order_busy_any;

  modport tx(output metric, output up, output order_busy, input field);

  modport cong(input metric, input up, input order_busy, output field, output order_busy_any);

  modport adapt(input metrics);

  modport ibuf(input order_busy_any);
endinterface
