// Access rules of the slot buffer clients.
module bs_slot_buffer_checker
  import bs_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 6
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_CLIENTS-1:0]                 client_en,
    input logic [NUM_CLIENTS-1:0][    SLOT_W-1:0] client_slot,
    input logic [NUM_CLIENTS-1:0][NUM_PLANES-1:0] client_planes,
    input logic [NUM_CLIENTS-1:0][     COL_W-1:0] client_addr,
    input logic [NUM_CLIENTS-1:0][NUM_PLANES-1:0] client_reads,
    input logic [NUM_CLIENTS-1:0][NUM_PLANES-1:0] client_writes
);

  // ONE CLIENT A PLANE
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
      logic [NUM_CLIENTS-1:0] users;

      always_comb begin
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          users[client] = client_en[client] && client_slot[client] == SLOT_W'(slot) &&
              client_planes[client][plane];
        end
      end

      no_collision :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users))
      else $error("clients %b meet on slot %0d plane %0d", users, slot, plane);
    end
  end

  // REQUEST RANGE AND RIGHTS
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    slot_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_en[client] |-> 32'(client_slot[client]) < NUM_SLOTS)
    else $error("client %0d addresses slot %0d", client, client_slot[client]);

    column_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_en[client] |-> 32'(client_addr[client]) < NUM_COLS)
    else $error("client %0d addresses column %0d", client, client_addr[client]);

    planes_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_en[client] |->
        client_planes[client] != '0 &&
        (client_planes[client] & ~(client_reads[client] | client_writes[client])) == '0)
    else $error("client %0d asks for planes %b outside its rights", client, client_planes[client]);
  end

endmodule
