// Entries of four results: receiver to crossing FIFO, crossing FIFO to discriminator
interface ufd_rdo_entry_if;
  import ufd_rdo_pkg::*;

  logic   valid;
  logic   ready;
  entry_t entry;

  modport source(output valid, output entry, input ready);
  modport sink(input valid, input entry, output ready);
  modport monitor(input valid, input ready, input entry);
endinterface
