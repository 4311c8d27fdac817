// RAM array from register-file tiles
module mr_ram_tile_array #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8,
    parameter integer IN_REG = 0
) (
    input wire clk,

    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,
    input wire [ WIDTH-1:0] wr_mask,

    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer TILE_W = 64;

  // Words of 32 bits or less share a tile row, one lane each, and are written
  // through the bit mask. This keeps narrow, deep arrays to a few tiles.
  localparam integer FOLD = (WIDTH <= 8) ? 8 : (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;
  localparam integer FOLD_W = $clog2(FOLD);
  localparam integer LANE_W = (FOLD_W > 0) ? FOLD_W : 1;
  localparam integer ROWS = (DEPTH + FOLD - 1) / FOLD;
  localparam integer TILE_DEPTH = (ROWS <= 64) ? 64 : 128;
  localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam integer ROW_TILES = (ROWS + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLS = (FOLD * WIDTH + TILE_W - 1) / TILE_W;
  localparam integer ROW_W = COLS * TILE_W;
  localparam integer SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam integer WIDE_W = ADDR_W + TILE_ADDR_W;
  localparam [LANE_W-1:0] LANE_MASK = {LANE_W{FOLD > 1}};

  // Split addresses into tile, row and lane
  wire [WIDE_W-1:0] wr_wide = {{TILE_ADDR_W{1'b0}}, wr_addr};
  wire [WIDE_W-1:0] wr_row = wr_wide >> FOLD_W;
  wire [WIDE_W-1:0] wr_tile = wr_row >> TILE_ADDR_W;
  wire [LANE_W-1:0] wr_lane = wr_addr[LANE_W-1:0] & LANE_MASK;

  wire [WIDE_W-1:0] rd_wide = {{TILE_ADDR_W{1'b0}}, rd_addr};
  wire [WIDE_W-1:0] rd_row = rd_wide >> FOLD_W;
  wire [WIDE_W-1:0] rd_tile = rd_row >> TILE_ADDR_W;
  wire [LANE_W-1:0] rd_lane = rd_addr[LANE_W-1:0] & LANE_MASK;

  wire [ROW_W-1:0] row_data;
  wire [ROW_W-1:0] row_mask;
  wire [ROW_TILES*ROW_W-1:0] tile_rd_data;
  wire [ROW_TILES-1:0] tile_wr_en;
  wire [ROW_TILES-1:0] tile_rd_en;

  genvar lane;
  genvar tile;
  genvar col;

  // Place the word in every lane and mask all but its own
  generate
    for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane
      assign row_data[lane*WIDTH+:WIDTH] = wr_data;
      assign row_mask[lane*WIDTH+:WIDTH] = (wr_lane == lane) ? wr_mask : {WIDTH{1'b0}};
    end

    if (ROW_W > FOLD * WIDTH) begin : g_pad
      assign row_data[ROW_W-1:FOLD*WIDTH] = {(ROW_W - FOLD * WIDTH) {1'b0}};
      assign row_mask[ROW_W-1:FOLD*WIDTH] = {(ROW_W - FOLD * WIDTH) {1'b0}};
    end
  endgenerate

  // Enable only the addressed row of tiles
  generate
    for (tile = 0; tile < ROW_TILES; tile = tile + 1) begin : g_tile_en
      assign tile_wr_en[tile] = wr_en && (wr_tile == tile);
      assign tile_rd_en[tile] = rd_en && (rd_tile == tile);
    end
  endgenerate

  // Group the macros for their copies of the address and enable registers
  localparam integer COPY_MACROS = 4;
  localparam integer COPIES = (ROW_TILES * COLS + COPY_MACROS - 1) / COPY_MACROS;

  wire [             ROW_W-1:0] pin_wr_data;
  wire [             ROW_W-1:0] pin_wr_mask;
  wire [  COPIES*ROW_TILES-1:0] pin_wr_en;
  wire [COPIES*TILE_ADDR_W-1:0] pin_wr_addr;
  wire [  COPIES*ROW_TILES-1:0] pin_rd_en;
  wire [COPIES*TILE_ADDR_W-1:0] pin_rd_addr;
  wire                          sel_rd_en;
  wire [             SEL_W-1:0] sel_rd_tile;
  wire [            LANE_W-1:0] sel_rd_lane;

  genvar copy;

  generate
    if (IN_REG != 0) begin : g_in_reg
      reg [ROW_W-1:0] wr_data_reg;
      reg [ROW_W-1:0] wr_mask_reg;
      reg rd_en_in_reg;
      reg [SEL_W-1:0] rd_tile_in_reg;
      reg [LANE_W-1:0] rd_lane_in_reg;

      // Register the data, the mask and the read selects once. The enables
      // follow the user's reset one cycle late and the tiles hold no reset
      // state, so they take no reset.
      always @(posedge clk) begin
        wr_data_reg <= row_data;
        wr_mask_reg <= row_mask;
        rd_en_in_reg <= rd_en;
        rd_tile_in_reg <= rd_tile[SEL_W-1:0];
        rd_lane_in_reg <= rd_lane;
      end

      assign pin_wr_data = wr_data_reg;
      assign pin_wr_mask = wr_mask_reg;
      assign sel_rd_en   = rd_en_in_reg;
      assign sel_rd_tile = rd_tile_in_reg;
      assign sel_rd_lane = rd_lane_in_reg;

      // Copy the addresses and enables for every group of macros. The copies
      // are equal, so they are kept apart from each other in synthesis, which
      // would otherwise merge them back into one register of high fan-out.
      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        reg [  ROW_TILES-1:0] wr_en_reg;
        reg [TILE_ADDR_W-1:0] wr_addr_reg;
        reg [  ROW_TILES-1:0] rd_en_reg;
        reg [TILE_ADDR_W-1:0] rd_addr_reg;

        (* keep *)
        always @(posedge clk) begin
          wr_en_reg   <= tile_wr_en;
          wr_addr_reg <= wr_row[TILE_ADDR_W-1:0];
          rd_en_reg   <= tile_rd_en;
          rd_addr_reg <= rd_row[TILE_ADDR_W-1:0];
        end

        assign pin_wr_en[copy*ROW_TILES+:ROW_TILES] = wr_en_reg;
        assign pin_wr_addr[copy*TILE_ADDR_W+:TILE_ADDR_W] = wr_addr_reg;
        assign pin_rd_en[copy*ROW_TILES+:ROW_TILES] = rd_en_reg;
        assign pin_rd_addr[copy*TILE_ADDR_W+:TILE_ADDR_W] = rd_addr_reg;
      end
    end else begin : g_in_wire
      assign pin_wr_data = row_data;
      assign pin_wr_mask = row_mask;
      assign sel_rd_en   = rd_en;
      assign sel_rd_tile = rd_tile[SEL_W-1:0];
      assign sel_rd_lane = rd_lane;

      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        assign pin_wr_en[copy*ROW_TILES+:ROW_TILES] = tile_wr_en;
        assign pin_wr_addr[copy*TILE_ADDR_W+:TILE_ADDR_W] = wr_row[TILE_ADDR_W-1:0];
        assign pin_rd_en[copy*ROW_TILES+:ROW_TILES] = tile_rd_en;
        assign pin_rd_addr[copy*TILE_ADDR_W+:TILE_ADDR_W] = rd_row[TILE_ADDR_W-1:0];
      end
    end
  endgenerate

  // Place the tiles, each on the pins of its group
  generate
    for (tile = 0; tile < ROW_TILES; tile = tile + 1) begin : g_tile
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam integer COPY = (tile * COLS + col) / COPY_MACROS;

        mr_ram_tile_macro #(
            .TILE_DEPTH(TILE_DEPTH),
            .TILE_ADDR_W(TILE_ADDR_W),
            .TILE_W(TILE_W)
        ) u_tile (
            .clk(clk),
            .wr_en(pin_wr_en[COPY*ROW_TILES+tile]),
            .wr_addr(pin_wr_addr[COPY*TILE_ADDR_W+:TILE_ADDR_W]),
            .wr_data(pin_wr_data[col*TILE_W+:TILE_W]),
            .wr_mask(pin_wr_mask[col*TILE_W+:TILE_W]),
            .rd_en(pin_rd_en[COPY*ROW_TILES+tile]),
            .rd_addr(pin_rd_addr[COPY*TILE_ADDR_W+:TILE_ADDR_W]),
            .rd_data(tile_rd_data[tile*ROW_W+col*TILE_W+:TILE_W])
        );
      end
    end
  endgenerate

  // Hold the read selects beside the registered tile outputs
  reg [ SEL_W-1:0] rd_tile_reg;
  reg [LANE_W-1:0] rd_lane_reg;

  always @(posedge clk) begin
    if (sel_rd_en) begin
      rd_tile_reg <= sel_rd_tile;
      rd_lane_reg <= sel_rd_lane;
    end
  end

  // Select the tile row, then the lane. Selects run over powers of two, so
  // the unused places are padded with zeros.
  localparam integer PAD_W = ((1 << SEL_W) - ROW_TILES) * ROW_W;

  wire [(ROW_TILES*ROW_W)+PAD_W:0] tile_rd_padded = {{(PAD_W + 1) {1'b0}}, tile_rd_data};
  wire [ROW_W-1:0] rd_row_data = tile_rd_padded[rd_tile_reg*ROW_W+:ROW_W];

  generate
    if (FOLD > 1) begin : g_lane_select
      assign rd_data = rd_row_data[rd_lane_reg*WIDTH+:WIDTH];
    end else begin : g_no_lane
      assign rd_data = rd_row_data[WIDTH-1:0];
    end
  endgenerate

endmodule
