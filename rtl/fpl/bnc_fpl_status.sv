// Packet layer errors and events

module bnc_fpl_status
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bnc_fpl_status_if.status status_bus,

    bnc_err_if.source err
);

  localparam int PORTS = FAB_PORTS;
  localparam int ErrKinds = 3;
  localparam int ErrSources = PORTS * ErrKinds;
  localparam int ErrCountW = 16;
  localparam int ReplayCountW = 4;
  localparam int ERR_KIND_LINK = 0;
  localparam int ERR_KIND_FATAL = 1;
  localparam int ERR_KIND_POISON = 2;
  localparam err_class_e KindClass[ErrKinds] = '{ERR_LINK_CRC, ERR_LINK_FATAL, ERR_POISON};

  typedef err_class_e source_class_t[ErrSources];

  function automatic source_class_t source_classes();
    source_class_t classes;
    for (int e = 0; e < ErrSources; e++) begin
      classes[e] = KindClass[e%ErrKinds];
    end
    return classes;
  endfunction

  localparam source_class_t SourceClass = source_classes();

  // Count every error per port and kind until it is reported, one a cycle.
  // An error held behind others keeps the first address of its kind.
  logic       [        ErrSources-1:0]                 err_arrive;
  pa_t        [        ErrSources-1:0]                 err_arrive_addr;
  logic       [        ErrSources-1:0][APB_DATA_W-1:0] err_arrive_detail;
  logic       [        ErrSources-1:0][ ErrCountW-1:0] err_count_q;
  pa_t        [        ErrSources-1:0]                 err_addr_q;
  logic       [        ErrSources-1:0][APB_DATA_W-1:0] err_detail_held_q;
  logic       [        ErrSources-1:0]                 err_request;
  logic       [        ErrSources-1:0]                 err_grant;
  logic       [$clog2(ErrSources)-1:0]                 err_grant_index;
  logic                                                err_pick;
  logic                                                err_valid_q;
  err_class_e                                          err_class_q;
  pa_t                                                 err_addr_out_q;
  logic       [        APB_DATA_W-1:0]                 err_detail_q;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < ErrKinds; k++) begin
        err_arrive[p*ErrKinds+k] = 1'b0;
        err_arrive_addr[p*ErrKinds+k] = '0;
        err_arrive_detail[p*ErrKinds+k] = '0;
      end
      err_arrive[p*ErrKinds+ERR_KIND_LINK] = status_bus.link_error[p];
      err_arrive_detail[p*ErrKinds+ERR_KIND_LINK] = APB_DATA_W'(p);
      err_arrive[p*ErrKinds+ERR_KIND_FATAL] = status_bus.link_fail_pulse[p];
      err_arrive_detail[p*ErrKinds+ERR_KIND_FATAL] = APB_DATA_W'(2 + p);
      err_arrive[p*ErrKinds+ERR_KIND_POISON] = status_bus.poison_error[p];
      err_arrive_addr[p*ErrKinds+ERR_KIND_POISON] = status_bus.poison_error_addr[p];
      err_arrive_detail[p*ErrKinds+ERR_KIND_POISON] = APB_DATA_W'(1);
    end
    for (int e = 0; e < ErrSources; e++) begin
      err_request[e] = err_count_q[e] != '0;
    end
  end

  bnc_rr_arb #(
      .N(ErrSources)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (err_request),
      .accept     (err_pick),
      .grant      (err_grant),
      .grant_index(err_grant_index)
  );

  assign err_pick = |err_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_count_q       <= '0;
      err_addr_q        <= '0;
      err_detail_held_q <= '0;
      err_valid_q       <= 1'b0;
      err_class_q       <= ERR_LINK_CRC;
      err_addr_out_q    <= '0;
      err_detail_q      <= '0;
    end else begin
      err_valid_q <= err_pick;
      if (err_pick) begin
        err_class_q    <= SourceClass[err_grant_index];
        err_addr_out_q <= err_addr_q[err_grant_index];
        err_detail_q   <= err_detail_held_q[err_grant_index];
      end
      for (int e = 0; e < ErrSources; e++) begin
        logic taken;
        taken = err_pick && err_grant[e];
        if (err_arrive[e] && !taken && (err_count_q[e] != '1)) begin
          err_count_q[e] <= err_count_q[e] + 1'b1;
        end else if (!err_arrive[e] && taken) begin
          err_count_q[e] <= err_count_q[e] - 1'b1;
        end
        if (err_arrive[e] && ((err_count_q[e] == '0) || (taken && (err_count_q[e] == ErrCountW'(1))))) begin
          err_addr_q[e]        <= err_arrive_addr[e];
          err_detail_held_q[e] <= err_arrive_detail[e];
        end
      end
    end
  end

  // Count every replay, carrying those of a busy cycle into the next ones
  logic [ReplayCountW-1:0] replay_pending_q;
  logic [ReplayCountW-1:0] replay_total;
  logic                    replay_pulse;
  logic                    replay_event_q;

  assign replay_total = replay_pending_q + ReplayCountW'(status_bus.replay_start[0]) +
                        ReplayCountW'(status_bus.replay_start[1]);
  assign replay_pulse = replay_total != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_pending_q <= '0;
      replay_event_q   <= 1'b0;
    end else begin
      replay_pending_q <= replay_total - ReplayCountW'(replay_pulse);
      replay_event_q   <= replay_pulse;
    end
  end

  assign err.err_valid  = err_valid_q;
  assign err.err_class  = err_class_q;
  assign err.err_addr   = err_addr_out_q;
  assign err.err_detail = err_detail_q;
  always_comb begin
    err.event_pulse = '0;
    err.event_pulse[int'(EV_REPLAY)] = replay_event_q;
  end

endmodule
