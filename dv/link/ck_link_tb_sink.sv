// Router input model fed by one link: holds packets by VC and frees them after a random delay.
module ck_link_tb_sink
  import ck_pkg::*;
#(
    parameter int unsigned SIDE = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              rx_valid,
    input  ck_flit_t                          rx_flit,
    output logic                              rx_free_valid,
    output ck_vc_t                            rx_free_vc,
    output logic     [NUM_VCS-1:0][OCC_W-1:0] rx_occupancy
);

  localparam int unsigned POOL = 9;
  localparam int unsigned CAPACITY = 21;

  typedef struct {
    longint unsigned due;
    int unsigned     vc;
  } release_t;

  // SETTINGS
  int unsigned     min_delay = 4;
  int unsigned     max_delay = 40;

  // STATE
  int unsigned     held                                            [NUM_VCS];
  release_t        releases                                        [      $];
  longint unsigned now;
  int unsigned     errors;
  int unsigned     freed_total;
  logic            in_packet;
  int unsigned     packet_vc;
  logic            releasing;  // a release is presented this cycle
  int unsigned     releasing_vc;

  function automatic int unsigned reservation(input int unsigned vc);
    return ck_vc_kind(ck_vc_t'(vc)) == KIND_E ? 2 : 1;
  endfunction

  function automatic int unsigned total_held();
    int unsigned total;
    total = 0;
    foreach (held[v]) total += held[v];
    return total;
  endfunction

  // Overflow by the credit rule: pool use over nine, E over two, or more than 21 packets.
  function automatic logic overflow();
    int unsigned pool_use;
    pool_use = 0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (ck_vc_kind(ck_vc_t'(v)) == KIND_E) begin
        if (held[v] > reservation(v)) return 1'b1;
      end else if (held[v] > reservation(v)) begin
        pool_use += held[v] - reservation(v);
      end
    end
    return pool_use > POOL || total_held() > CAPACITY;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (held[v]) held[v] = 0;
      releases.delete();
      in_packet = 1'b0;
      releasing = 1'b0;
      rx_free_valid <= 1'b0;
      rx_free_vc <= '0;
      rx_occupancy <= '0;
    end else begin
      logic [NUM_VCS-1:0][OCC_W-1:0] occupancy;
      now++;

      // A packet leaves the occupancy at the edge that ends its release pulse, as in the input
      // buffer, so occupancy and the partner's freed counter always describe the same moment.
      if (releasing) begin
        held[releasing_vc]--;
        freed_total++;
        releasing = 1'b0;
      end

      // Arrivals
      if (rx_valid) begin
        if (rx_flit.head) begin
          if (in_packet) begin
            $display("ERROR: side %0d header inside a packet", SIDE);
            errors++;
          end
          held[rx_flit.vc]++;
          packet_vc = rx_flit.vc;
          in_packet = 1'b1;
          if (overflow()) begin
            $display("ERROR: side %0d input overflow on VC %0d, %0d held", SIDE, rx_flit.vc,
                     held[rx_flit.vc]);
            errors++;
          end
        end else if (!in_packet) begin
          $display("ERROR: side %0d payload outside a packet", SIDE);
          errors++;
        end else if (32'(rx_flit.vc) != packet_vc) begin
          $display("ERROR: side %0d payload VC %0d in a packet of VC %0d", SIDE, rx_flit.vc,
                   packet_vc);
          errors++;
        end
        if (rx_flit.tail && in_packet) begin
          release_t entry;
          entry.due = now + longint'($urandom_range(max_delay, min_delay));
          entry.vc  = packet_vc;
          releases.push_back(entry);
          in_packet = 1'b0;
        end
      end

      // One release a cycle, oldest due first
      rx_free_valid <= 1'b0;
      for (int i = 0; i < releases.size(); i++) begin
        if (releases[i].due <= now) begin
          rx_free_valid <= 1'b1;
          rx_free_vc <= ck_vc_t'(releases[i].vc);
          releasing = 1'b1;
          releasing_vc = releases[i].vc;
          releases.delete(i);
          break;
        end
      end

      foreach (held[v]) occupancy[v] = OCC_W'(held[v]);
      rx_occupancy <= occupancy;
    end
  end

  function automatic logic empty();
    return total_held() == 0 && !in_packet;
  endfunction

  function automatic logic idle();
    return releases.size() == 0 && !in_packet && !releasing && total_held() == 0;
  endfunction

endmodule
