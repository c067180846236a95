// Receiver beats and buffer numbers on their way to the pool

interface bnc_fpl_beat_if #(
    parameter int TICKET_W = 6
);
  import bnc_pkg::*;

  // One beat of an accepted data packet
  logic                                  beat_valid;
  logic   [BEAT_IDX_W-1:0]               beat_index;
  logic                                  beat_poison;
  beat_t                                 beat_data;

  // The buffer of an accepted data packet, given at its head
  logic                                  id_valid;
  vnet_e                                 id_vnet;
  lb_id_t                                id_buffer;

  // Data packets of each network written whole into the pool
  logic   [ FAB_VNETS-1:0][TICKET_W-1:0] written;

  modport receiver(
      output beat_valid,
      output beat_index,
      output beat_poison,
      output beat_data,
      output id_valid,
      output id_vnet,
      output id_buffer,
      input written
  );

  modport stage(
      input beat_valid,
      input beat_index,
      input beat_poison,
      input beat_data,
      input id_valid,
      input id_vnet,
      input id_buffer,
      output written
  );
endinterface
