// First-word fall-through FIFO in flops, or in a 1R1W RAM for large depths.
module flt_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PtrBits = $clog2(DEPTH);
  localparam int unsigned CountBits = $clog2(DEPTH + 1);
  localparam int unsigned FlopDepthMax = 64;

  logic push;
  logic pop;
  logic [CountBits-1:0] count_next;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign count_next = count_o + CountBits'(push) - CountBits'(pop);

  // OCCUPANCY
  // Ready is a flop so that it stays low during reset and in the first cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o    <= '0;
      in_ready_o <= 1'b0;
    end else begin
      count_o    <= count_next;
      in_ready_o <= count_next != CountBits'(DEPTH);
    end
  end

  if (DEPTH <= FlopDepthMax) begin : g_flops

    // FLOP STORAGE
    T [DEPTH-1:0] storage;
    logic [PtrBits-1:0] write_ptr;
    logic [PtrBits-1:0] read_ptr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr   <= '0;
        read_ptr    <= '0;
        out_valid_o <= 1'b0;
      end else begin
        if (push) begin
          write_ptr <= write_ptr + 1'b1;
        end
        if (pop) begin
          read_ptr <= read_ptr + 1'b1;
        end
        out_valid_o <= count_next != '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        storage[write_ptr] <= in_data_i;
      end
    end

    assign out_data_o = storage[read_ptr];

  end else begin : g_ram

    // RAM STORAGE
    // A pushed word shows at the output three cycles later, from a four-entry prefetch queue.
    // RAM reads are issued from registered state only, and four entries sustain a pop per cycle.
    localparam int unsigned PrefetchDepth = 4;
    localparam int unsigned PrefetchBits = $clog2(PrefetchDepth);
    localparam int unsigned Width = $bits(T);

    typedef logic [PrefetchBits:0] prefetch_count_t;
    localparam prefetch_count_t PrefetchFull = prefetch_count_t'(PrefetchDepth);

    logic            [        PtrBits:0] write_ptr;
    logic            [        PtrBits:0] read_ptr;
    logic                                ram_read;
    logic                                read_in_flight;
    logic            [        Width-1:0] read_data;
    T                [PrefetchDepth-1:0] prefetch;
    logic            [ PrefetchBits-1:0] prefetch_write;
    logic            [ PrefetchBits-1:0] prefetch_read;
    prefetch_count_t                     prefetch_count;
    prefetch_count_t                     prefetch_count_next;
    logic                                prefetch_room;

    assign prefetch_room = prefetch_count + prefetch_count_t'(read_in_flight) < PrefetchFull;
    assign ram_read = write_ptr != read_ptr && prefetch_room;
    assign prefetch_count_next = prefetch_count + prefetch_count_t'(read_in_flight)
        - prefetch_count_t'(pop);

    flt_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_read),
        .rd_addr_i(read_ptr[PtrBits-1:0]),
        .rd_data_o(read_data),
        .wr_en_i  (push),
        .wr_addr_i(write_ptr[PtrBits-1:0]),
        .wr_data_i(in_data_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr      <= '0;
        read_ptr       <= '0;
        read_in_flight <= 1'b0;
        prefetch_write <= '0;
        prefetch_read  <= '0;
        prefetch_count <= '0;
      end else begin
        if (push) begin
          write_ptr <= write_ptr + 1'b1;
        end
        if (ram_read) begin
          read_ptr <= read_ptr + 1'b1;
        end
        read_in_flight <= ram_read;
        if (read_in_flight) begin
          prefetch_write <= prefetch_write + 1'b1;
        end
        if (pop) begin
          prefetch_read <= prefetch_read + 1'b1;
        end
        prefetch_count <= prefetch_count_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_in_flight) begin
        prefetch[prefetch_write] <= T'(read_data);
      end
    end

    assign out_valid_o = prefetch_count != '0;
    assign out_data_o  = prefetch[prefetch_read];

  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "flt_fifo: DEPTH must be a power of two, at least 2");
  end

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}))
  else $error("flt_fifo: unknown handshake output");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountBits'(DEPTH))
  else $error("flt_fifo: count %0d above depth", count_o);

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == CountBits'(DEPTH) |-> !push)
  else $error("flt_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == '0 |-> !pop)
  else $error("flt_fifo: pop while empty");

  logic out_stalled;
  assign out_stalled = out_valid_o && !out_ready_i;

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> out_valid_o)
  else $error("flt_fifo: valid dropped while stalled");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_data_o))
  else $error("flt_fifo: output changed while stalled");
`endif

endmodule
