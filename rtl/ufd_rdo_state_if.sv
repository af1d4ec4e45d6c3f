// Discriminated groups, one per cycle at most, always accepted. A cut marks the end of the
// readout in progress after a flush and carries no results.
interface ufd_rdo_state_if;
  import ufd_rdo_pkg::*;

  logic                  valid;
  kind_e                 kind;
  group_t                group;
  logic    [COUNT_W-1:0] count;
  logic                  first;
  logic                  start;
  logic                  finish;
  logic                  damaged;
  logic                  stray;
  logic                  cut;
  state_e  [  LANES-1:0] states;
  logic    [  LANES-1:0] feedback_en;
  result_t [  LANES-1:0] results;

  modport source(
      output valid,
      output kind,
      output group,
      output count,
      output first,
      output start,
      output finish,
      output damaged,
      output stray,
      output cut,
      output states,
      output feedback_en,
      output results
  );
  modport sink(
      input valid,
      input kind,
      input group,
      input count,
      input first,
      input start,
      input finish,
      input damaged,
      input stray,
      input cut,
      input states,
      input feedback_en,
      input results
  );
endinterface
