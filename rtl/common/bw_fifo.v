// First-word fall-through FIFO, in flops when small and in a 1R1W RAM otherwise.
module bw_fifo #(
    parameter W     = 32,
    parameter DEPTH = 4,
    parameter CW    = $clog2(DEPTH + 1)
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          in_valid,
    output wire          in_ready,
    input  wire [ W-1:0] in_data,
    output wire          out_valid,
    input  wire          out_ready,
    output wire [ W-1:0] out_data,
    output reg  [CW-1:0] count
);

  localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PW-1:0] LAST = LAST_INDEX[PW-1:0];
  localparam integer DEPTH_COUNT = DEPTH;
  localparam [CW-1:0] FULL = DEPTH_COUNT[CW-1:0];
  localparam USE_RAM = (W * DEPTH > 4096);

  reg  alive;  // low in reset so nothing is taken
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      count <= {CW{1'b0}};
    end else begin
      alive <= 1'b1;
      count <= count + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, pop};
    end
  end

  assign in_ready = alive && (count != FULL);

  generate
    if (!USE_RAM) begin : g_flops

      // FLOP STORAGE
      reg [W-1:0] entries[0:DEPTH-1];
      reg [PW-1:0] write_ptr;
      reg [PW-1:0] read_ptr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_ptr <= {PW{1'b0}};
          read_ptr  <= {PW{1'b0}};
        end else begin
          if (push) write_ptr <= (write_ptr == LAST) ? {PW{1'b0}} : write_ptr + 1'b1;
          if (pop) read_ptr <= (read_ptr == LAST) ? {PW{1'b0}} : read_ptr + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (push) entries[write_ptr] <= in_data;
      end

      assign out_valid = (count != {CW{1'b0}});
      assign out_data  = entries[read_ptr];

    end else begin : g_ram

      // RAM STORAGE WITH A TWO-ENTRY OUTPUT QUEUE
      reg [PW-1:0] write_ptr;
      reg [PW-1:0] read_ptr;
      reg [CW-1:0] ram_count;
      reg read_pending;
      reg [1:0] queue_count;
      reg queue_head;
      reg [W-1:0] queue_data[0:1];
      wire [W-1:0] ram_data;

      wire          bypass = push && (ram_count == {CW{1'b0}}) && !read_pending
                             && (queue_count - {1'b0, pop} < 2'd2);
      wire ram_write = push && !bypass;
      wire          ram_read = (ram_count != {CW{1'b0}})
                               && (queue_count + {1'b0, read_pending} - {1'b0, pop} < 2'd2);
      wire queue_push = bypass || read_pending;
      wire [0:0] queue_tail = queue_head + queue_count[0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_ptr <= {PW{1'b0}};
          read_ptr <= {PW{1'b0}};
          ram_count <= {CW{1'b0}};
          read_pending <= 1'b0;
          queue_count <= 2'd0;
          queue_head <= 1'b0;
        end else begin
          if (ram_write) write_ptr <= (write_ptr == LAST) ? {PW{1'b0}} : write_ptr + 1'b1;
          if (ram_read) read_ptr <= (read_ptr == LAST) ? {PW{1'b0}} : read_ptr + 1'b1;
          ram_count <= ram_count + {{(CW - 1) {1'b0}}, ram_write} - {{(CW - 1) {1'b0}}, ram_read};
          read_pending <= ram_read;
          queue_count <= queue_count + {1'b0, queue_push} - {1'b0, pop};
          if (pop) queue_head <= !queue_head;
        end
      end

      always @(posedge clk) begin
        if (queue_push) queue_data[queue_tail] <= read_pending ? ram_data : in_data;
      end

      bw_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_write),
          .wr_addr(write_ptr),
          .wr_data(in_data),
          .rd_en  (ram_read),
          .rd_addr(read_ptr),
          .rd_data(ram_data)
      );

      assign out_valid = (queue_count != 2'd0);
      assign out_data  = queue_data[queue_head];

    end
  endgenerate

endmodule
