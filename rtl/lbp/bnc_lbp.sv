// Line buffer pool

module bnc_lbp
  import bnc_pkg::*;
#(
    parameter int unsigned LB_ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    bnc_lb_ctl_if.pool sla,
    bnc_lb_ctl_if.pool rrt,
    bnc_lb_ctl_if.pool ht,
    bnc_lb_ctl_if.pool ise,
    bnc_lb_ctl_if.pool ucm,
    bnc_lb_ctl_if.pool fpl,

    bnc_lb_wr_if.pool wr_sla,
    bnc_lb_wr_if.pool wr_fab0,
    bnc_lb_wr_if.pool wr_fab1,

    bnc_lb_rd_if.pool rd_sla,
    bnc_lb_rd_if.pool rd_fab0,
    bnc_lb_rd_if.pool rd_fab1
);

  localparam int unsigned CLIENTS = 6;
  localparam int unsigned WRITERS = 3;
  localparam int unsigned READERS = 3;

  // Gather the control clients
  logic [CLIENTS-1:0] reserve_valid;
  lb_class_e [CLIENTS-1:0] reserve_class;
  logic [CLIENTS-1:0] reserve_grant;
  logic [CLIENTS-1:0] alloc_valid;
  logic [CLIENTS-1:0] alloc_offer;
  logic [CLIENTS-1:0] alloc_grant;
  lb_id_t [CLIENTS-1:0] alloc_id;
  logic [CLIENTS-1:0] free_valid;
  lb_class_e [CLIENTS-1:0] free_class;
  lb_id_t [CLIENTS-1:0] free_id;
  logic [CLIENTS-1:0] cancel_valid;
  lb_class_e [CLIENTS-1:0] cancel_class;

  assign reserve_valid = {fpl.reserve_valid, ucm.reserve_valid, ise.reserve_valid,
                          ht.reserve_valid, rrt.reserve_valid, sla.reserve_valid};
  assign reserve_class = {fpl.reserve_class, ucm.reserve_class, ise.reserve_class,
                          ht.reserve_class, rrt.reserve_class, sla.reserve_class};
  assign alloc_valid = {fpl.alloc_valid, ucm.alloc_valid, ise.alloc_valid, ht.alloc_valid,
                        rrt.alloc_valid, sla.alloc_valid};
  assign free_valid = {fpl.free_valid, ucm.free_valid, ise.free_valid, ht.free_valid,
                       rrt.free_valid, sla.free_valid};
  assign free_class = {fpl.free_class, ucm.free_class, ise.free_class, ht.free_class,
                       rrt.free_class, sla.free_class};
  assign free_id = {fpl.free_id, ucm.free_id, ise.free_id, ht.free_id, rrt.free_id,
                    sla.free_id};
  assign cancel_valid = {fpl.cancel_valid, ucm.cancel_valid, ise.cancel_valid,
                         ht.cancel_valid, rrt.cancel_valid, sla.cancel_valid};
  assign cancel_class = {fpl.cancel_class, ucm.cancel_class, ise.cancel_class,
                         ht.cancel_class, rrt.cancel_class, sla.cancel_class};

  assign {fpl.reserve_grant, ucm.reserve_grant, ise.reserve_grant, ht.reserve_grant,
          rrt.reserve_grant, sla.reserve_grant} = reserve_grant;
  assign {fpl.alloc_grant, ucm.alloc_grant, ise.alloc_grant, ht.alloc_grant, rrt.alloc_grant,
          sla.alloc_grant} = alloc_grant;
  assign {fpl.alloc_id, ucm.alloc_id, ise.alloc_id, ht.alloc_id, rrt.alloc_id,
          sla.alloc_id} = alloc_id;

  bnc_lbp_alloc #(
      .ENTRIES(LB_ENTRIES),
      .CLIENTS(CLIENTS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_valid(reserve_valid),
      .reserve_class(reserve_class),
      .reserve_grant(reserve_grant),
      .alloc_valid(alloc_valid),
      .alloc_grant(alloc_offer),
      .alloc_id(alloc_id),
      .free_valid(free_valid),
      .free_class(free_class),
      .free_id(free_id),
      .cancel_valid(cancel_valid),
      .cancel_class(cancel_class)
  );

  // Gate every ready and grant with a reset copy of its own. The copy drives
  // only these gates, so the outputs do not wait for the buffer tree of the
  // pool's reset.
  assign alloc_grant = alloc_offer & {CLIENTS{port_rst_n}};

  // Gather the data ports
  logic [WRITERS-1:0] wr_valid;
  logic [WRITERS-1:0] wr_ready;
  logic [WRITERS-1:0] wr_offer;
  logic [READERS-1:0] rd_req_offer;
  lb_id_t [WRITERS-1:0] wr_id;
  logic [WRITERS-1:0][BEAT_IDX_W-1:0] wr_beat;
  beat_t [WRITERS-1:0] wr_data;
  logic [WRITERS-1:0] wr_poison;
  logic [READERS-1:0] rd_req_valid;
  logic [READERS-1:0] rd_req_ready;
  lb_id_t [READERS-1:0] rd_req_id;
  logic [READERS-1:0][BEAT_IDX_W-1:0] rd_req_beat;
  logic [READERS-1:0] rd_rsp_valid;
  logic [READERS-1:0] rd_rsp_ready;
  beat_t [READERS-1:0] rd_rsp_data;
  logic [READERS-1:0] rd_rsp_poison;

  assign wr_valid = {wr_fab1.valid, wr_fab0.valid, wr_sla.valid};
  assign wr_id = {wr_fab1.id, wr_fab0.id, wr_sla.id};
  assign wr_beat = {wr_fab1.beat, wr_fab0.beat, wr_sla.beat};
  assign wr_data = {wr_fab1.data, wr_fab0.data, wr_sla.data};
  assign wr_poison = {wr_fab1.poison, wr_fab0.poison, wr_sla.poison};
  assign wr_ready = wr_offer & {WRITERS{port_rst_n}};
  assign {wr_fab1.ready, wr_fab0.ready, wr_sla.ready} = wr_ready;

  assign rd_req_valid = {rd_fab1.req_valid, rd_fab0.req_valid, rd_sla.req_valid};
  assign rd_req_id = {rd_fab1.req_id, rd_fab0.req_id, rd_sla.req_id};
  assign rd_req_beat = {rd_fab1.req_beat, rd_fab0.req_beat, rd_sla.req_beat};
  assign rd_rsp_ready = {rd_fab1.rsp_ready, rd_fab0.rsp_ready, rd_sla.rsp_ready};
  assign rd_req_ready = rd_req_offer & {READERS{port_rst_n}};
  assign {rd_fab1.req_ready, rd_fab0.req_ready, rd_sla.req_ready} = rd_req_ready;
  assign {rd_fab1.rsp_valid, rd_fab0.rsp_valid, rd_sla.rsp_valid} = rd_rsp_valid;
  assign {rd_fab1.rsp_data, rd_fab0.rsp_data, rd_sla.rsp_data} = rd_rsp_data;
  assign {rd_fab1.rsp_poison, rd_fab0.rsp_poison, rd_sla.rsp_poison} = rd_rsp_poison;

  bnc_lbp_data #(
      .ENTRIES(LB_ENTRIES),
      .WRITERS(WRITERS),
      .READERS(READERS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_offer),
      .wr_id(wr_id),
      .wr_beat(wr_beat),
      .wr_data(wr_data),
      .wr_poison(wr_poison),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_offer),
      .rd_req_id(rd_req_id),
      .rd_req_beat(rd_req_beat),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_poison(rd_rsp_poison)
  );

endmodule
