// Line buffer pool reservation, allocation and release

// A reservation is a count held for a class. Allocation turns one reservation
// of the class into a buffer ID and never fails while a reservation is held.
// Free returns the buffer and its reservation. Cancel returns a reservation
// that was never allocated.
//
// Every client drives reserve, free and cancel from flops. A reserve request
// asks for one reservation in the cycle it is asserted, and reserve_grant,
// also from a flop, answers it in the next cycle. A refused request is
// dropped, and the client asks again.
//
// alloc_grant and alloc_id show the head of the client's stash from flops,
// whether or not alloc_valid is asserted. A buffer is allocated in a cycle in
// which both alloc_valid and alloc_grant are asserted.
interface bnc_lb_ctl_if;
  import bnc_pkg::*;

  logic reserve_valid;
  lb_class_e reserve_class;
  logic reserve_grant;

  logic alloc_valid;
  lb_class_e alloc_class;
  logic alloc_grant;
  lb_id_t alloc_id;

  logic free_valid;
  lb_class_e free_class;
  lb_id_t free_id;

  logic cancel_valid;
  lb_class_e cancel_class;

  modport client(
      output reserve_valid,
      output reserve_class,
      input reserve_grant,
      output alloc_valid,
      output alloc_class,
      input alloc_grant,
      input alloc_id,
      output free_valid,
      output free_class,
      output free_id,
      output cancel_valid,
      output cancel_class
  );

  modport pool(
      input reserve_valid,
      input reserve_class,
      output reserve_grant,
      input alloc_valid,
      input alloc_class,
      output alloc_grant,
      output alloc_id,
      input free_valid,
      input free_class,
      input free_id,
      input cancel_valid,
      input cancel_class
  );
endinterface
