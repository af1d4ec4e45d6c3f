// Admission of a new readout: the discriminator asks with the head's start entry, the round
// assembler grants from its room, and take marks the cycle the start entry is popped
interface ufd_rdo_admit_if;
  import ufd_rdo_pkg::*;

  logic  request;
  kind_e kind;
  logic  first;
  logic  grant;
  logic  take;

  modport requester(output request, output kind, output first, output take, input grant);
  modport granter(input request, input kind, input first, input take, output grant);
  modport monitor(input request, input kind, input first, input take, input grant);
endinterface
