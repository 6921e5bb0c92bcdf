// ---------------------------------------------------------------------------
// tmg_fifo.v : synchronous FIFO with level output
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter [8*24-1:0] MACRO = "fakeregfile_128x64",
    parameter integer LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire               full,
    output wire               empty,
    output wire [LEVEL_W-1:0] level
);

  localparam integer REG_LIMIT_BITS = 4096;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];

  // ===========================================================================
  // Level and flags
  // ===========================================================================
  reg  [LEVEL_W-1:0] level_reg;
  reg  [LEVEL_W-1:0] level_next;
  reg                ready_reg;
  reg                full_reg;
  reg                empty_reg;
  wire               push;
  wire               pop;

  assign push = s_valid && ready_reg;
  assign pop  = m_ready && !empty_reg;

  always @(*) begin
    level_next = level_reg;
    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  // s_ready stays low in reset and rises one cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {LEVEL_W{1'b0}};
      ready_reg <= 1'b0;
      full_reg  <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      level_reg <= level_next;
      ready_reg <= (level_next != LEVEL_FULL);
      full_reg  <= (level_next == LEVEL_FULL);
      empty_reg <= (level_next == {LEVEL_W{1'b0}});
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = !empty_reg;
  assign full    = full_reg;
  assign empty   = empty_reg;
  assign level   = level_reg;

  generate
    // =========================================================================
    // Register storage: head register plus a ring of DEPTH - 1 entries
    // =========================================================================
    if (DEPTH * WIDTH <= REG_LIMIT_BITS) begin : g_registers
      reg  [WIDTH-1:0] head_reg;
      wire             head_free;

      assign head_free = empty_reg || pop;

      if (DEPTH == 1) begin : g_head_only
        always @(posedge clk) begin
          if (head_free && push) begin
            head_reg <= s_data;
          end
        end

      end else begin : g_body
        localparam integer BODY_DEPTH = DEPTH - 1;
        localparam integer POINTER_W = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;
        localparam integer BODY_LAST = BODY_DEPTH - 1;
        localparam [POINTER_W-1:0] POINTER_LAST = BODY_LAST[POINTER_W-1:0];

        reg     [    WIDTH-1:0] body              [0:BODY_DEPTH-1];
        reg     [    WIDTH-1:0] body_head;
        reg     [POINTER_W-1:0] write_pointer_reg;
        reg     [POINTER_W-1:0] read_pointer_reg;
        wire                    body_empty;
        wire                    body_write;
        wire                    body_read;
        integer                 entry;

        // Head takes the oldest body entry, or the pushed word when the
        // body is empty.
        assign body_empty = (level_reg <= {{(LEVEL_W - 1) {1'b0}}, 1'b1});
        assign body_read  = head_free && !body_empty;
        assign body_write = push && !(head_free && body_empty);

        always @(posedge clk) begin
          if (!rst_n) begin
            write_pointer_reg <= {POINTER_W{1'b0}};
            read_pointer_reg  <= {POINTER_W{1'b0}};
          end else begin
            if (body_write) begin
              write_pointer_reg <= (write_pointer_reg == POINTER_LAST) ?
                  {POINTER_W{1'b0}} : write_pointer_reg + 1'b1;
            end
            if (body_read) begin
              read_pointer_reg <= (read_pointer_reg == POINTER_LAST) ?
                  {POINTER_W{1'b0}} : read_pointer_reg + 1'b1;
            end
          end
        end

        // Read mux over the entries that exist, so a pointer past the end
        // gives the same word in simulation and in the netlist
        always @(*) begin
          body_head = body[0];
          for (entry = 1; entry < BODY_DEPTH; entry = entry + 1) begin
            if (read_pointer_reg == entry[POINTER_W-1:0]) begin
              body_head = body[entry];
            end
          end
        end

        always @(posedge clk) begin
          if (body_write) begin
            body[write_pointer_reg] <= s_data;
          end
          if (body_read) begin
            head_reg <= body_head;
          end else if (head_free && push) begin
            head_reg <= s_data;
          end
        end
      end

      assign m_data = head_reg;

      // =========================================================================
      // RAM storage: two output registers in front of a 1R1W RAM
      // =========================================================================
    end else if (DEPTH < 4) begin : g_unsupported
      // Elaboration stops here on purpose, because the RAM form needs at
      // least two words of RAM behind its two output registers.
      tmg_fifo_too_shallow_for_ram u_unsupported ();

    end else begin : g_ram
      // Two output registers cover the read latency of the RAM, so the RAM
      // holds at most DEPTH - 2 words.
      localparam integer RAM_DEPTH = DEPTH - 2;
      localparam integer POINTER_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
      localparam integer COUNT_W = $clog2(RAM_DEPTH + 1);
      localparam integer RAM_LAST = RAM_DEPTH - 1;
      localparam [POINTER_W-1:0] POINTER_LAST = RAM_LAST[POINTER_W-1:0];

      reg  [POINTER_W-1:0] write_pointer_reg;
      reg  [POINTER_W-1:0] read_pointer_reg;
      reg  [  COUNT_W-1:0] ram_count_reg;
      wire                 ram_count_up;
      wire                 ram_count_down;
      reg                  arriving_reg;
      reg  [          1:0] out_count_reg;
      reg  [    WIDTH-1:0] out_first_reg;
      reg  [    WIDTH-1:0] out_second_reg;
      wire [    WIDTH-1:0] ram_rdata;
      wire [          1:0] out_kept;
      wire [          1:0] out_taken;
      wire                 ram_empty;
      wire                 bypass;
      wire                 ram_write;
      wire                 ram_read;
      wire [    WIDTH-1:0] first_new;

      // Output registers
      assign out_kept  = out_count_reg - {1'b0, pop};
      assign out_taken = out_kept + {1'b0, arriving_reg};
      assign ram_empty = (ram_count_reg == {COUNT_W{1'b0}});

      // The pushed word skips the RAM only when nothing older is stored there
      // and an output register is free after this cycle's arrival.
      assign bypass    = push && ram_empty && (out_taken < 2'd2);
      assign ram_write = push && !bypass;
      assign ram_read  = !ram_empty && (out_taken < 2'd2);
      assign first_new = arriving_reg ? ram_rdata : s_data;

      assign ram_count_up   = ram_write && !ram_read;
      assign ram_count_down = ram_read && !ram_write;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg <= {POINTER_W{1'b0}};
          read_pointer_reg  <= {POINTER_W{1'b0}};
          ram_count_reg     <= {COUNT_W{1'b0}};
          arriving_reg      <= 1'b0;
          out_count_reg     <= 2'd0;
        end else begin
          if (ram_write) begin
            write_pointer_reg <= (write_pointer_reg == POINTER_LAST) ?
                {POINTER_W{1'b0}} : write_pointer_reg + 1'b1;
          end
          if (ram_read) begin
            read_pointer_reg <= (read_pointer_reg == POINTER_LAST) ?
                {POINTER_W{1'b0}} : read_pointer_reg + 1'b1;
          end
          if (ram_count_up) begin
            ram_count_reg <= ram_count_reg + 1'b1;
          end else if (ram_count_down) begin
            ram_count_reg <= ram_count_reg - 1'b1;
          end
          arriving_reg  <= ram_read;
          out_count_reg <= out_taken + {1'b0, bypass};
        end
      end

      // New words fill the output registers in arrival order
      always @(posedge clk) begin
        if (out_kept == 2'd0) begin
          if (arriving_reg || bypass) begin
            out_first_reg <= first_new;
          end
          if (arriving_reg && bypass) begin
            out_second_reg <= s_data;
          end
        end else begin
          if (pop) begin
            out_first_reg <= out_second_reg;
          end
          if (out_kept == 2'd1 && (arriving_reg || bypass)) begin
            out_second_reg <= first_new;
          end
        end
      end

      tmg_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (WIDTH),
          .MACRO (MACRO),
          .ADDR_W(POINTER_W)
      ) u_ram (
          .clk  (clk),
          .re   (ram_read),
          .raddr(read_pointer_reg),
          .rdata(ram_rdata),
          .we   (ram_write),
          .waddr(write_pointer_reg),
          .wdata(s_data)
      );

      assign m_data = out_first_reg;
    end
  endgenerate

endmodule

`default_nettype wire
