// Link agent data jobs and beats

interface bnc_sla_beat_if;
  import bnc_sla_pkg::*;

  // Lines of tracker completions, and data of the home tracker stream
  logic cmp_job_valid;
  logic cmp_job_ready;
  sla_job_t cmp_job;
  logic ht_job_valid;
  logic ht_job_ready;
  sla_job_t ht_job;

  // Head of the beat queue, and whether a second beat waits behind it
  logic beat_valid;
  logic beat_pair;
  sla_beat_t beat_head;
  logic beat_pop;

  modport engine(
      input cmp_job_valid,
      output cmp_job_ready,
      input cmp_job,
      input ht_job_valid,
      output ht_job_ready,
      input ht_job,
      output beat_valid,
      output beat_pair,
      output beat_head,
      input beat_pop
  );

  modport packer(
      output cmp_job_valid,
      input cmp_job_ready,
      output cmp_job,
      output ht_job_valid,
      input ht_job_ready,
      output ht_job,
      input beat_valid,
      input beat_pair,
      input beat_head,
      output beat_pop
  );
endinterface
