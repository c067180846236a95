// Error and event reports to the CSR block

interface bnc_err_if;
  import bnc_pkg::*;

  logic err_valid;
  err_class_e err_class;
  pa_t err_addr;
  logic [APB_DATA_W-1:0] err_detail;

  logic [EVENTS-1:0] event_pulse;

  modport source(output err_valid, output err_class, output err_addr, output err_detail,
                 output event_pulse);
  modport sink(input err_valid, input err_class, input err_addr, input err_detail,
               input event_pulse);
endinterface
