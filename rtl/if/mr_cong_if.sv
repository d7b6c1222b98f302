// ============================================================================
// mr_cong_if.sv : output metric out, every metric and field back
// ============================================================================

interface mr_cong_if;
  import mr_pkg::*;

  // this port's output metric, registered in mr_tx
  logic [METRIC_BITS-1:0]                  metric;

  // every output's metric as seen by this port's input, at most four cycles
  // after the event that changed it
  logic [  NUM_PORTS-1:0][METRIC_BITS-1:0] metrics;

  // congestion field for this port's credit messages
  logic [  CONG_BITS-1:0]                  field;

  modport tx(output metric, input field);

  modport cong(input metric, output metrics, output field);

  modport adapt(input metrics);
endinterface
