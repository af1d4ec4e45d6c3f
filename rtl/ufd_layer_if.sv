// Layer reads from the window store; one response per accepted request, in request order
interface ufd_layer_if;
  import ufd_pkg::*;

  logic     req_valid;
  logic     req_ready;
  basis_e   req_basis;
  slot_t    req_slot;
  logic     rsp_valid;
  det_row_t rsp_row;

  modport requester(output req_valid, output req_basis, output req_slot, input req_ready,
                    input rsp_valid, input rsp_row);
  modport server(input req_valid, input req_basis, input req_slot, output req_ready,
                 output rsp_valid, output rsp_row);
endinterface
