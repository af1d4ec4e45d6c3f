// Initial status rows from the extractor into the growth status table, one per layer in order
interface ufd_row_if;
  import ufd_pkg::*;

  logic        valid;
  logic        ready;
  layer_t      layer;
  status_row_t status;

  modport source(output valid, output layer, output status, input ready);
  modport sink(input valid, input layer, input status, output ready);
  modport monitor(input valid, input ready, input layer, input status);
endinterface
