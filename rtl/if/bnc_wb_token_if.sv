// Writeback tokens reserved by the link agent

interface bnc_wb_token_if;
  // Reserve one token (valid and ready), and give one back unused (pulse)
  logic ask;
  logic grant;
  logic give_back;
  // The tracker takes a request that spends a token (WbMtoI or Evict)
  logic spend_ready;

  modport agent(output ask, input grant, output give_back, input spend_ready);
  modport tracker(input ask, output grant, input give_back, output spend_ready);
endinterface
