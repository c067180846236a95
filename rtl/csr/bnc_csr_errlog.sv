// Error logs and event counters

module bnc_csr_errlog
  import bnc_pkg::*;
#(
    parameter int unsigned SOURCES = 8
) (
    input logic clk,
    input logic rst_n,

    // Reports from the units
    input logic [SOURCES-1:0] report_valid,
    input err_class_e [SOURCES-1:0] report_class,
    input pa_t [SOURCES-1:0] report_addr,
    input logic [SOURCES-1:0][APB_DATA_W-1:0] report_detail,
    input logic [SOURCES-1:0][EVENTS-1:0] event_pulse,

    // Software access
    input logic [ERR_CLASSES-1:0] status_clear,
    input logic [ERR_CLASSES-1:0] count_clear,
    input logic [EVENTS-1:0] event_clear,

    output logic [ERR_CLASSES-1:0] status,
    output pa_t [ERR_CLASSES-1:0] first_addr,
    output logic [ERR_CLASSES-1:0][APB_DATA_W-1:0] first_detail,
    output logic [ERR_CLASSES-1:0][APB_DATA_W-1:0] count,
    output logic [EVENTS-1:0][APB_DATA_W-1:0] event_count
);

  localparam int unsigned SRC_COUNT_W = $clog2(SOURCES + 1);

  typedef logic [SRC_COUNT_W-1:0] src_count_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // Register the raw reports
  logic [SOURCES-1:0] in_valid;
  err_class_e [SOURCES-1:0] in_class;
  pa_t [SOURCES-1:0] in_addr;
  logic [SOURCES-1:0][APB_DATA_W-1:0] in_detail;
  logic [SOURCES-1:0][EVENTS-1:0] in_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      in_event <= '0;
    end else begin
      in_valid <= report_valid;
      in_event <= event_pulse;
    end
  end

  always_ff @(posedge clk) begin
    in_class <= report_class;
    in_addr <= report_addr;
    in_detail <= report_detail;
  end

  // Count reports per class and pick the lowest source
  src_count_t [ERR_CLASSES-1:0] class_hits;
  logic [ERR_CLASSES-1:0] class_any;
  pa_t [ERR_CLASSES-1:0] class_addr;
  logic [ERR_CLASSES-1:0][APB_DATA_W-1:0] class_detail;
  src_count_t [EVENTS-1:0] event_hits;

  always_comb begin
    for (int c = 0; c < ERR_CLASSES; c++) begin
      class_hits[c] = '0;
      class_any[c] = 1'b0;
      class_addr[c] = '0;
      class_detail[c] = '0;
      for (int s = SOURCES - 1; s >= 0; s--) begin
        if (in_valid[s] && (int'(in_class[s]) == c)) begin
          class_hits[c] = class_hits[c] + 1'b1;
          class_any[c] = 1'b1;
          class_addr[c] = in_addr[s];
          class_detail[c] = in_detail[s];
        end
      end
    end
    for (int e = 0; e < EVENTS; e++) begin
      event_hits[e] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        event_hits[e] = event_hits[e] + src_count_t'(in_event[s][e]);
      end
    end
  end

  src_count_t [ERR_CLASSES-1:0] sum_hits;
  logic [ERR_CLASSES-1:0] sum_any;
  pa_t [ERR_CLASSES-1:0] sum_addr;
  logic [ERR_CLASSES-1:0][APB_DATA_W-1:0] sum_detail;
  src_count_t [EVENTS-1:0] sum_events;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_any <= '0;
      sum_hits <= '0;
      sum_events <= '0;
    end else begin
      sum_any <= class_any;
      sum_hits <= class_hits;
      sum_events <= event_hits;
    end
  end

  always_ff @(posedge clk) begin
    sum_addr <= class_addr;
    sum_detail <= class_detail;
  end

  // Saturate on the carry out of the add
  logic [ERR_CLASSES-1:0][APB_DATA_W:0] count_next;
  logic [EVENTS-1:0][APB_DATA_W:0] event_next;

  always_comb begin
    for (int c = 0; c < ERR_CLASSES; c++) begin
      count_next[c] = {1'b0, count[c]} + (APB_DATA_W + 1)'(sum_hits[c]);
    end
    for (int e = 0; e < EVENTS; e++) begin
      event_next[e] = {1'b0, event_count[e]} + (APB_DATA_W + 1)'(sum_events[e]);
    end
  end

  // Update the logs. A clear in the same cycle as a new report loses to it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      first_addr <= '0;
      first_detail <= '0;
      count <= '0;
    end else begin
      for (int c = 0; c < ERR_CLASSES; c++) begin
        if (sum_any[c]) begin
          status[c] <= 1'b1;
          if (!status[c] || status_clear[c]) begin
            first_addr[c] <= sum_addr[c];
            first_detail[c] <= sum_detail[c];
          end
        end else if (status_clear[c]) begin
          status[c] <= 1'b0;
        end

        if (count_clear[c]) begin
          count[c] <= word_t'(sum_hits[c]);
        end else if (count_next[c][APB_DATA_W]) begin
          count[c] <= '1;
        end else begin
          count[c] <= count_next[c][APB_DATA_W-1:0];
        end
      end
    end
  end

  // Count events, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count <= '0;
    end else begin
      for (int e = 0; e < EVENTS; e++) begin
        if (event_clear[e]) begin
          event_count[e] <= word_t'(sum_events[e]);
        end else if (event_next[e][APB_DATA_W]) begin
          event_count[e] <= '1;
        end else begin
          event_count[e] <= event_next[e][APB_DATA_W-1:0];
        end
      end
    end
  end

endmodule
