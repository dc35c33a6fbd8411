// Two-port RAM wrapper against a reference array, in either view
module tb_ram_tp #(
    parameter integer DEPTH  = 1024,
    parameter integer WIDTH  = 128,
    parameter integer CYCLES = 20000
);

  localparam integer ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer MIN_COLLISIONS = CYCLES / 20;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic ram_rd_en = 1'b0;
  logic [ADDR_BITS-1:0] ram_rd_addr = '0;
  logic [WIDTH-1:0] ram_rd_data;
  logic ram_wr_en = 1'b0;
  logic [ADDR_BITS-1:0] ram_wr_addr = '0;
  logic [WIDTH-1:0] ram_wr_data = '0;

  dem_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ram_rd_en(ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en(ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data)
  );

  // Reference array. A read takes the word before this edge's write. A reset
  // clears the read data until the next read, and the word written at the
  // edge before it or during it may keep its old value, so it is not checked
  // until it is written again.
  logic [WIDTH-1:0] model_words[DEPTH];
  bit model_written[DEPTH];
  bit expect_known = 1'b0;
  logic [WIDTH-1:0] expect_word;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned collisions = 0;
  int unsigned recent_reads = 0;
  int unsigned resets = 0;
  int unsigned reset_reads = 0;
  logic [ADDR_BITS-1:0] last_wr_addr = '0;
  bit last_wr_en = 1'b0;

  always @(posedge clk) begin
    if (expect_known) begin
      checks++;
      if (ram_rd_data !== expect_word) begin
        errors++;
        if (errors <= 10) begin
          $error("read data %h, expected %h", ram_rd_data, expect_word);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_known <= 1'b1;
      expect_word  <= '0;
      if (last_wr_en) begin
        model_written[last_wr_addr] <= 1'b0;
      end
      if (ram_wr_en) begin
        model_written[ram_wr_addr] <= 1'b0;
      end
      last_wr_en <= 1'b0;
    end else begin
      if (ram_rd_en) begin
        expect_known <= model_written[ram_rd_addr];
        expect_word  <= model_words[ram_rd_addr];
        if (ram_wr_en && (ram_wr_addr == ram_rd_addr)) begin
          collisions++;
        end
        if (last_wr_en && (last_wr_addr == ram_rd_addr)) begin
          recent_reads++;
        end
      end

      if (ram_wr_en) begin
        model_words[ram_wr_addr]   <= ram_wr_data;
        model_written[ram_wr_addr] <= 1'b1;
      end
      last_wr_en   <= ram_wr_en;
      last_wr_addr <= ram_wr_addr;
    end
  end

  // Random word and address. Addresses favour the ends of the array, the
  // word being written and the word written a cycle ago.
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int low = 0; low < WIDTH; low += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_BITS-1:0] random_addr(input logic [ADDR_BITS-1:0] write_addr,
                                                       input logic [ADDR_BITS-1:0] previous_addr);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 25) begin
      return write_addr;
    end else if (pick < 35) begin
      return previous_addr;
    end else if (pick < 40) begin
      return '0;
    end else if (pick < 45) begin
      return ADDR_BITS'(DEPTH - 1);
    end
    return ADDR_BITS'($urandom_range(DEPTH - 1));
  endfunction

  int seed;
  int reset_left = 0;
  logic [ADDR_BITS-1:0] write_addr = '0;
  logic [ADDR_BITS-1:0] previous_addr = '0;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // Reset from the start, released just after an edge
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Fill every word, with reads between
    for (int index = 0; index < DEPTH; index++) begin
      @(posedge clk);
      ram_wr_en <= 1'b1;
      write_addr = ADDR_BITS'(index);
      ram_wr_addr <= write_addr;
      ram_wr_data <= random_word();
      ram_rd_en   <= ($urandom_range(1) != 0);
      ram_rd_addr <= ADDR_BITS'($urandom_range(DEPTH - 1));
    end

    // Random traffic, the write address chosen first. Resets fall between
    // edges in mid-traffic, traffic goes on while they last, and the first
    // cycle after each both reads and writes.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % (CYCLES / 4) == CYCLES / 8) begin
        @(negedge clk);
        rst_n = 1'b0;
        resets++;
        reset_left = 2 + $urandom_range(3);
      end
      @(posedge clk);
      previous_addr = write_addr;
      write_addr = ($urandom_range(3) == 0) ? previous_addr : ADDR_BITS'($urandom_range(DEPTH - 1));
      ram_wr_en   <= ($urandom_range(3) != 0);
      ram_wr_addr <= write_addr;
      ram_wr_data <= random_word();
      ram_rd_en   <= ($urandom_range(3) != 0);
      ram_rd_addr <= random_addr(write_addr, previous_addr);
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n <= 1'b1;
          ram_wr_en <= 1'b1;
          ram_rd_en <= 1'b1;
          reset_reads++;
        end
      end
    end

    // Idle cycles, where the read data must hold
    @(posedge clk);
    ram_wr_en <= 1'b0;
    ram_rd_en <= 1'b0;
    repeat (4) @(posedge clk);
    ram_wr_en   <= 1'b1;
    ram_wr_addr <= ram_rd_addr;
    ram_wr_data <= ~ram_wr_data;
    repeat (4) @(posedge clk);
    ram_wr_en <= 1'b0;
    repeat (4) @(posedge clk);

    $display("%0d checks, %0d collisions, %0d reads of the word written a cycle before", checks,
             collisions, recent_reads);
    $display("%0d resets, %0d accesses in the first cycle after one", resets, reset_reads);
    if (errors != 0) begin
      $error("%0d read errors", errors);
    end else if ((collisions < MIN_COLLISIONS) || (recent_reads < MIN_COLLISIONS)) begin
      $error("too few collisions for the test to mean anything");
    end else if ((resets < 4) || (reset_reads != resets)) begin
      $error("too few resets, or an access missing after one");
    end else begin
      $display("TEST ram_tp PASSED");
    end
    $finish;
  end

endmodule
