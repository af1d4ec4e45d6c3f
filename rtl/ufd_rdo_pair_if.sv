// Pairing entries from the round assembler into the logical unit's FIFO
interface ufd_rdo_pair_if;
  import ufd_rdo_pkg::*;

  logic                           push;
  pair_entry_t                    entry;
  logic        [PAIR_LEVEL_W-1:0] free;

  modport source(output push, output entry, input free);
  modport sink(input push, input entry, output free);
  modport monitor(input push, input entry, input free);
endinterface
