// Root lookups during a growth scan; responses return in request order and are never stalled
interface ufd_find_if;
  import ufd_pkg::*;

  logic    req_valid;
  logic    req_ready;
  vertex_t req_vertex;
  logic    rsp_valid;
  vertex_t rsp_root;
  logic    rsp_parity;
  logic    rsp_boundary;

  modport requester(output req_valid, output req_vertex, input req_ready, input rsp_valid,
                    input rsp_root, input rsp_parity, input rsp_boundary);
  modport server(input req_valid, input req_vertex, output req_ready, output rsp_valid,
                 output rsp_root, output rsp_parity, output rsp_boundary);
  modport monitor(input req_valid, input req_ready, input req_vertex, input rsp_valid,
                  input rsp_root, input rsp_parity, input rsp_boundary);
endinterface
