Barrage-NC
==========

Barrage-NC is a cache-coherent node controller. It sits beside one server
socket and joins up to 32 single-socket nodes into one shared-memory machine
through two 256-bit fabric ports. It keeps a 16-way sparse export directory
for the local lines that other nodes hold and a 16-way remote-line directory
for the remote lines that its own socket holds, and it tracks up to 128
remote requests in flight.

The documents are:

- "Architecture": units, pipelines, RAMs, flow control and budgets.
- "Interface": ports, socket link, fabric link, registers and reset, the
  reference for verification.
- "Protocol state tables": the coherence protocol state by state, as checked
  by the protocol models.
- "Verification": the test plan, cover points and make targets.
- "Design review": the failing cases found in review and by the protocol
  models, and their fixes.
- "Results": synthesis, timing and area of each unit.
