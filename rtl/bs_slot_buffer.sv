// Plane RAMs of the three slots, shared by six clients routed by slot number.
module bs_slot_buffer
  import bs_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    bs_slot_if.buffer rx_port,         // H S1 S2 D
    bs_slot_if.buffer dec_read_port,   // H S1 S2 M
    bs_slot_if.buffer dec_write_port,  // X
    bs_slot_if.buffer drain_port,      // X
    bs_slot_if.buffer mask_port,       // M
    bs_slot_if.buffer learn_port       // H S1 S2 D X
);

  // CLIENTS
  localparam int unsigned NUM_CLIENTS = 6;
  localparam int unsigned CLIENT_RX = 0;
  localparam int unsigned CLIENT_DEC_READ = 1;
  localparam int unsigned CLIENT_DEC_WRITE = 2;
  localparam int unsigned CLIENT_DRAIN = 3;
  localparam int unsigned CLIENT_MASK = 4;
  localparam int unsigned CLIENT_LEARN = 5;

  typedef logic [NUM_PLANES-1:0] plane_mask_t;  // bit n is plane_e value n

  localparam plane_mask_t MASK_H = plane_mask_t'(1) << PLANE_H;
  localparam plane_mask_t MASK_S1 = plane_mask_t'(1) << PLANE_S1;
  localparam plane_mask_t MASK_S2 = plane_mask_t'(1) << PLANE_S2;
  localparam plane_mask_t MASK_D = plane_mask_t'(1) << PLANE_D;
  localparam plane_mask_t MASK_M = plane_mask_t'(1) << PLANE_M;
  localparam plane_mask_t MASK_X = plane_mask_t'(1) << PLANE_X;

  // Planes each client may read and write. An access outside them is ignored.
  localparam plane_mask_t [NUM_CLIENTS-1:0] READ_RIGHTS = '{
      CLIENT_LEARN: MASK_H | MASK_S1 | MASK_S2 | MASK_D | MASK_X,
      CLIENT_MASK: '0,
      CLIENT_DRAIN: MASK_X,
      CLIENT_DEC_WRITE: '0,
      CLIENT_DEC_READ: MASK_H | MASK_S1 | MASK_S2 | MASK_M,
      CLIENT_RX: MASK_H | MASK_D
  };

  localparam plane_mask_t [NUM_CLIENTS-1:0] WRITE_RIGHTS = '{
      CLIENT_LEARN: '0,
      CLIENT_MASK: MASK_M,
      CLIENT_DRAIN: '0,
      CLIENT_DEC_WRITE: MASK_X,
      CLIENT_DEC_READ: '0,
      CLIENT_RX: MASK_H | MASK_S1 | MASK_S2 | MASK_D
  };

  typedef logic [NUM_PLANES-1:0][Z-1:0] plane_words_t;

  logic         [NUM_CLIENTS-1:0]             client_en;
  logic         [NUM_CLIENTS-1:0]             client_we;
  logic         [NUM_CLIENTS-1:0][SLOT_W-1:0] client_slot;
  plane_mask_t  [NUM_CLIENTS-1:0]             client_planes;
  logic         [NUM_CLIENTS-1:0][ COL_W-1:0] client_addr;
  plane_words_t [NUM_CLIENTS-1:0]             client_wdata;
  plane_words_t [NUM_CLIENTS-1:0]             client_rdata;

  // PORT UNPACKING
  assign client_en[CLIENT_RX] = rx_port.en;
  assign client_we[CLIENT_RX] = rx_port.we;
  assign client_slot[CLIENT_RX] = rx_port.slot;
  assign client_planes[CLIENT_RX] = rx_port.planes;
  assign client_addr[CLIENT_RX] = rx_port.addr;
  assign client_wdata[CLIENT_RX] = rx_port.wdata;
  assign rx_port.rdata = client_rdata[CLIENT_RX];

  assign client_en[CLIENT_DEC_READ] = dec_read_port.en;
  assign client_we[CLIENT_DEC_READ] = dec_read_port.we;
  assign client_slot[CLIENT_DEC_READ] = dec_read_port.slot;
  assign client_planes[CLIENT_DEC_READ] = dec_read_port.planes;
  assign client_addr[CLIENT_DEC_READ] = dec_read_port.addr;
  assign client_wdata[CLIENT_DEC_READ] = dec_read_port.wdata;
  assign dec_read_port.rdata = client_rdata[CLIENT_DEC_READ];

  assign client_en[CLIENT_DEC_WRITE] = dec_write_port.en;
  assign client_we[CLIENT_DEC_WRITE] = dec_write_port.we;
  assign client_slot[CLIENT_DEC_WRITE] = dec_write_port.slot;
  assign client_planes[CLIENT_DEC_WRITE] = dec_write_port.planes;
  assign client_addr[CLIENT_DEC_WRITE] = dec_write_port.addr;
  assign client_wdata[CLIENT_DEC_WRITE] = dec_write_port.wdata;
  assign dec_write_port.rdata = client_rdata[CLIENT_DEC_WRITE];

  assign client_en[CLIENT_DRAIN] = drain_port.en;
  assign client_we[CLIENT_DRAIN] = drain_port.we;
  assign client_slot[CLIENT_DRAIN] = drain_port.slot;
  assign client_planes[CLIENT_DRAIN] = drain_port.planes;
  assign client_addr[CLIENT_DRAIN] = drain_port.addr;
  assign client_wdata[CLIENT_DRAIN] = drain_port.wdata;
  assign drain_port.rdata = client_rdata[CLIENT_DRAIN];

  assign client_en[CLIENT_MASK] = mask_port.en;
  assign client_we[CLIENT_MASK] = mask_port.we;
  assign client_slot[CLIENT_MASK] = mask_port.slot;
  assign client_planes[CLIENT_MASK] = mask_port.planes;
  assign client_addr[CLIENT_MASK] = mask_port.addr;
  assign client_wdata[CLIENT_MASK] = mask_port.wdata;
  assign mask_port.rdata = client_rdata[CLIENT_MASK];

  assign client_en[CLIENT_LEARN] = learn_port.en;
  assign client_we[CLIENT_LEARN] = learn_port.we;
  assign client_slot[CLIENT_LEARN] = learn_port.slot;
  assign client_planes[CLIENT_LEARN] = learn_port.planes;
  assign client_addr[CLIENT_LEARN] = learn_port.addr;
  assign client_wdata[CLIENT_LEARN] = learn_port.wdata;
  assign learn_port.rdata = client_rdata[CLIENT_LEARN];

  // ACCESS DECODE
  plane_mask_t [NUM_CLIENTS-1:0] client_reads;
  plane_mask_t [NUM_CLIENTS-1:0] client_writes;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_reads[client] = '0;
      client_writes[client] = '0;
      if (client_en[client] && 32'(client_slot[client]) < NUM_SLOTS) begin
        if (client_we[client]) begin
          client_writes[client] = client_planes[client] & WRITE_RIGHTS[client];
        end else begin
          client_reads[client] = client_planes[client] & READ_RIGHTS[client];
        end
      end
    end
  end

  // PLANE RAMS
  logic [NUM_SLOTS-1:0][NUM_PLANES-1:0][Z-1:0] ram_rdata;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
      logic [NUM_CLIENTS-1:0] select;
      logic                   ram_en;
      logic                   ram_we;
      logic [      COL_W-1:0] ram_addr;
      logic [          Z-1:0] ram_wdata;

      // The scheduler keeps clients of one plane apart, so the select is one-hot and an AND-OR
      // mux is enough. The checker flags a collision.
      always_comb begin
        ram_we    = 1'b0;
        ram_addr  = '0;
        ram_wdata = '0;
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          select[client] = (client_reads[client][plane] || client_writes[client][plane]) &&
              client_slot[client] == SLOT_W'(slot);
          if (select[client]) begin
            ram_addr = ram_addr | client_addr[client];
          end
          if (select[client] && client_writes[client][plane]) begin
            ram_we    = 1'b1;
            ram_wdata = ram_wdata | client_wdata[client][plane];
          end
        end
        ram_en = |select;
      end

      bs_ram_1rw #(
          .WIDTH(Z),
          .DEPTH(NUM_COLS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[slot][plane])
      );
    end
  end

  // READ RETURN
  // The RAM output is muxed by the slot of the read and registered, which gives the two-cycle
  // read latency of the client port.
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    if (READ_RIGHTS[client] != '0) begin : g_reader
      logic [SLOT_W-1:0] read_slot_q;

      always_ff @(posedge clk) begin
        if (client_en[client] && !client_we[client]) begin
          read_slot_q <= client_slot[client];
        end
      end

      for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
        if (READ_RIGHTS[client][plane]) begin : g_readable
          logic         read_q;
          logic [Z-1:0] selected;
          logic [Z-1:0] rdata_q;

          always_ff @(posedge clk) begin
            if (!rst_n) begin
              read_q <= 1'b0;
            end else begin
              read_q <= client_reads[client][plane];
            end
          end

          always_comb begin
            selected = '0;
            for (int index = 0; index < NUM_SLOTS; index++) begin
              if (read_slot_q == SLOT_W'(index)) begin
                selected = ram_rdata[index][plane];
              end
            end
          end

          always_ff @(posedge clk) begin
            if (read_q) begin
              rdata_q <= selected;
            end
          end

          assign client_rdata[client][plane] = rdata_q;
        end else begin : g_write_only
          assign client_rdata[client][plane] = '0;
        end
      end
    end else begin : g_writer
      assign client_rdata[client] = '0;
    end
  end

endmodule
