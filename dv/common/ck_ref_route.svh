// ROUTE RULES
// Legal outputs of a packet at one router, written from the routing rules of the specification
// and kept apart from the route function of ck_pkg. Expects ck_pkg to be imported.

// Result of a legality query: the packet may not use the output VC, may use it freely, or may
// use it only while the downstream escape VC holds at least one or two free credits.
localparam int CK_REF_ILLEGAL = -1;
localparam int CK_REF_FREE = 0;
localparam int CK_REF_ESC_ONE = 1;
localparam int CK_REF_ESC_TWO = 2;

function automatic int ck_ref_coord(input ck_xyz_t node, input int dim);
  case (dim)
    0: return int'(node.x);
    1: return int'(node.y);
    default: return int'(node.z);
  endcase
endfunction

function automatic int ck_ref_ring(input ck_route_cfg_t rc, input int dim);
  return int'(rc.ring[dim]);
endfunction

function automatic int ck_ref_port_dim(input int port);
  return port / 2;
endfunction

function automatic bit ck_ref_is_link(input int port);
  return port >= 0 && port < int'(NUM_LINKS);
endfunction

// Hops needed in the + direction, 0 to k-1.
function automatic int ck_ref_offset(input ck_route_cfg_t rc, input ck_xyz_t here,
                                     input ck_xyz_t dst, input int dim);
  int k;
  int offset;
  k = ck_ref_ring(rc, dim);
  if (k <= 1) return 0;
  offset = ck_ref_coord(dst, dim) - ck_ref_coord(here, dim);
  while (offset < 0) offset += k;
  while (offset >= k) offset -= k;
  return offset;
endfunction

// Minimal directions in one dimension, bit 0 for + and bit 1 for -.
function automatic bit [1:0] ck_ref_dirs(input ck_route_cfg_t rc, input ck_xyz_t here,
                                         input ck_xyz_t dst, input int dim);
  int k;
  int offset;
  k = ck_ref_ring(rc, dim);
  offset = ck_ref_offset(rc, here, dst, dim);
  if (offset == 0) return 2'b00;
  if (2 * offset < k) return 2'b01;
  if (2 * offset > k) return 2'b10;
  return 2'b11;
endfunction

function automatic bit [5:0] ck_ref_productive(input ck_route_cfg_t rc, input ck_xyz_t here,
                                               input ck_xyz_t dst);
  bit [5:0] prod;
  for (int dim = 0; dim < 3; dim++) begin
    bit [1:0] dirs;
    dirs = ck_ref_dirs(rc, here, dst, dim);
    prod[2*dim] = dirs[0];
    prod[2*dim+1] = dirs[1];
  end
  return prod;
endfunction

// Dimension-order port, or the header's host port at the destination. A tie goes + from an even
// coordinate and - from an odd one.
function automatic int ck_ref_dor_port(input ck_route_cfg_t rc, input ck_xyz_t here,
                                       input ck_xyz_t dst, input bit dst_host);
  for (int dim = 0; dim < 3; dim++) begin
    bit [1:0] dirs;
    dirs = ck_ref_dirs(rc, here, dst, dim);
    if (dirs == 2'b01) return 2 * dim;
    if (dirs == 2'b10) return 2 * dim + 1;
    if (dirs == 2'b11) return 2 * dim + ck_ref_coord(here, dim) % 2;
  end
  return dst_host ? int'(PORT_H1) : int'(PORT_H0);
endfunction

function automatic ck_xyz_t ck_ref_neighbour(input ck_route_cfg_t rc, input ck_xyz_t here,
                                             input int port);
  int dim;
  int k;
  int c;
  ck_xyz_t next;
  next = here;
  if (!ck_ref_is_link(port)) return next;
  dim = ck_ref_port_dim(port);
  k   = ck_ref_ring(rc, dim);
  c   = ck_ref_coord(here, dim) + ((port % 2 == 0) ? 1 : -1);
  if (c < 0) c += k;
  if (c >= k) c -= k;
  case (dim)
    0: next.x = ck_coord_t'(c);
    1: next.y = ck_coord_t'(c);
    default: next.z = ck_coord_t'(c);
  endcase
  return next;
endfunction

// The dateline of a dimension is the link between D and D+1 mod k, in both directions.
function automatic bit ck_ref_crosses(input ck_route_cfg_t rc, input ck_xyz_t here, input int port);
  int dim;
  int k;
  int d;
  int c;
  if (!ck_ref_is_link(port)) return 1'b0;
  dim = ck_ref_port_dim(port);
  k   = ck_ref_ring(rc, dim);
  d   = int'(rc.dateline[dim]);
  c   = ck_ref_coord(here, dim);
  if (port % 2 == 0) return c == d;
  return c == ((d + 1 == k) ? 0 : d + 1);
endfunction

// Lookahead fields for the router at node.
function automatic ck_la_t ck_ref_lookahead(input ck_route_cfg_t rc, input ck_xyz_t node,
                                            input ck_xyz_t dst, input bit dst_host);
  ck_la_t la;
  la.prod = ck_ref_productive(rc, node, dst);
  la.port = ck_port_e'(ck_ref_dor_port(rc, node, dst, dst_host));
  return la;
endfunction

function automatic ck_vc_t ck_ref_vc(input int cls, input ck_vc_kind_e kind);
  return ck_vc_t'(cls * int'(VCS_PER_CLASS) + int'(kind));
endfunction

function automatic int ck_ref_vc_class(input ck_vc_t vc);
  return int'(vc) >= int'(VCS_PER_CLASS) ? 1 : 0;
endfunction

function automatic ck_vc_kind_e ck_ref_vc_kind(input ck_vc_t vc);
  return ck_vc_kind_e'(int'(vc) % int'(VCS_PER_CLASS));
endfunction

// Ordered VC on the next hop: D1 on the dateline hop and while the packet stays in that dimension
// on D1, D0 after a turn and from a host port.
function automatic ck_vc_kind_e ck_ref_ordered_kind(input ck_route_cfg_t rc, input int in_port,
                                                    input ck_vc_kind_e in_kind, input int out_port);
  if (ck_ref_crosses(rc, rc.here, out_port)) return KIND_D1;
  if (in_kind == KIND_D1 && ck_ref_is_link(
          in_port
      ) && ck_ref_port_dim(
          in_port
      ) == ck_ref_port_dim(
          out_port
      ))
    return KIND_D1;
  return KIND_D0;
endfunction

// Continuing on an escape ring means leaving by the link opposite the one the packet came in on.
function automatic bit ck_ref_continues(input int in_port, input int out_port);
  if (!ck_ref_is_link(in_port) || !ck_ref_is_link(out_port)) return 1'b0;
  return ck_ref_port_dim(in_port) == ck_ref_port_dim(out_port) && in_port != out_port;
endfunction

// Legality of one output VC for a packet at the router rc.here.
function automatic int ck_ref_route_check(
    input ck_route_cfg_t rc, input int in_port, input ck_vc_t in_vc, input ck_xyz_t dst,
    input bit dst_host, input int out_port, input ck_vc_t out_vc);
  int cls;
  ck_vc_kind_e kind;
  ck_vc_kind_e out_kind;
  int dor;
  bit [5:0] prod;
  cls  = ck_ref_vc_class(in_vc);
  kind = ck_ref_vc_kind(in_vc);
  if (ck_ref_vc_class(out_vc) != cls) return CK_REF_ILLEGAL;
  out_kind = ck_ref_vc_kind(out_vc);
  dor = ck_ref_dor_port(rc, rc.here, dst, dst_host);
  prod = ck_ref_productive(rc, rc.here, dst);

  // ejection
  if (!ck_ref_is_link(dor))
    return (out_port == dor && out_kind == KIND_D0) ? CK_REF_FREE : CK_REF_ILLEGAL;

  case (kind)
    KIND_D0, KIND_D1: begin
      if (out_port != dor) return CK_REF_ILLEGAL;
      return out_kind == ck_ref_ordered_kind(
          rc, in_port, kind, out_port
      ) ? CK_REF_FREE : CK_REF_ILLEGAL;
    end
    KIND_A0, KIND_A1: begin
      if ((out_kind == KIND_A0 || out_kind == KIND_A1) && out_port < int'(NUM_LINKS) && prod[out_port])
        return CK_REF_FREE;
      if (out_kind == KIND_E && out_port == dor) return CK_REF_ESC_TWO;
      return CK_REF_ILLEGAL;
    end
    KIND_E: begin
      if (out_kind != KIND_E || out_port != dor) return CK_REF_ILLEGAL;
      return ck_ref_continues(in_port, out_port) ? CK_REF_ESC_ONE : CK_REF_ESC_TWO;
    end
    default: return CK_REF_ILLEGAL;
  endcase
endfunction

// Every legal output VC of a packet, one bit per port and VC, for messages and directed checks.
function automatic bit [NUM_PORTS-1:0][NUM_VCS-1:0] ck_ref_route_set(
    input ck_route_cfg_t rc, input int in_port, input ck_vc_t in_vc, input ck_xyz_t dst,
    input bit dst_host);
  bit [NUM_PORTS-1:0][NUM_VCS-1:0] set;
  set = '0;
  for (int port = 0; port < int'(NUM_PORTS); port++)
  for (int vc = 0; vc < int'(NUM_VCS); vc++)
  set[port][vc] = ck_ref_route_check(rc, in_port, in_vc, dst, dst_host, port, ck_vc_t'(vc)) !=
      CK_REF_ILLEGAL;
  return set;
endfunction
