// Random self-checking testbench of tdy_fifo, tdy_fifo_ram, tdy_ram_1p and tdy_ram_1r1w.
package tb_common_pkg;
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t %s", $time, what);
    end
  endfunction
endpackage

// FIFO against a queue model, with random push, pop and flush. A word of
// tdy_fifo_ram (RAM = 1) may take up to two cycles more to reach the pop side.
module tb_fifo_check #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PUSH_PCT = 60,
    parameter int unsigned POP_PCT = 60,
    parameter bit RAM = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done
);
  import tb_common_pkg::*;

  logic flush;
  logic push_valid;
  logic [WIDTH-1:0] push_data;
  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic pop_ready;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic [WIDTH-1:0] model[$];
  int unsigned max_seen = 0;
  int unsigned wait_cycles = 0;  // cycles the model held words and pop_valid was low

  if (RAM) begin : g_ram
    tdy_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (flush),
        .i_push_valid(push_valid),
        .i_push_data (push_data),
        .o_push_ready(push_ready),
        .o_pop_valid (pop_valid),
        .o_pop_data  (pop_data),
        .i_pop_ready (pop_ready),
        .o_count     (count)
    );
  end else begin : g_flops
    tdy_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (flush),
        .i_push_valid(push_valid),
        .i_push_data (push_data),
        .o_push_ready(push_ready),
        .o_pop_valid (pop_valid),
        .o_pop_data  (pop_data),
        .i_pop_ready (pop_ready),
        .o_count     (count)
    );
  end

  always @(negedge i_clk) begin
    push_valid <= ($urandom_range(99) < PUSH_PCT);
    push_data  <= WIDTH'($urandom());
    pop_ready  <= ($urandom_range(99) < POP_PCT);
    flush      <= ($urandom_range(999) < 5);
  end

  // A pop in the flush cycle completes, a push in the flush cycle is dropped.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model.delete();
    end else begin
      if (RAM) begin
        check(!pop_valid || model.size() != 0, $sformatf("fifo_ram %0d pop_valid", DEPTH));
        wait_cycles = (model.size() != 0 && !pop_valid) ? wait_cycles + 1 : 0;
        check(wait_cycles <= 2, $sformatf("fifo_ram %0d word not offered", DEPTH));
      end else begin
        check(pop_valid == (model.size() != 0), $sformatf("fifo %0d pop_valid", DEPTH));
      end
      check(push_ready == (model.size() < DEPTH), $sformatf("fifo %0d push_ready", DEPTH));
      check(32'(count) == model.size(), $sformatf(
            "fifo %0d count %0d model %0d", DEPTH, count, model.size()));
      if (pop_valid && pop_ready && model.size() != 0) begin
        check(pop_data == model[0], $sformatf("fifo %0d data %h model %h", DEPTH, pop_data, model[0]
              ));
        void'(model.pop_front());
      end
      if (flush) begin
        model.delete();
      end else if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
      if (model.size() > max_seen) max_seen = model.size();
    end
  end

  always @(posedge i_done)
    check(
        max_seen == DEPTH, $sformatf("fifo %0d never filled (max %0d)", DEPTH, max_seen));
endmodule

// Single-port RAM against an array model.
module tb_ram_1p_check #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 512
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done
);
  import tb_common_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit expect_valid = 0;
  logic [WIDTH-1:0] expect_data;
  int unsigned reads = 0;

  tdy_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  always @(negedge i_clk) begin
    en    <= i_rst_n && ($urandom_range(99) < 80);
    we    <= ($urandom_range(99) < 50);
    addr  <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

  always @(posedge i_clk) begin
    if (expect_valid) begin
      check(rdata == expect_data, $sformatf("ram_1p %0dx%0d read", DEPTH, WIDTH));
      reads++;
    end
    expect_valid <= 0;
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1;
    end else if (en && written[addr]) begin
      expect_valid <= 1;
      expect_data  <= model[addr];
    end
  end

  always @(posedge i_done)
    check(
        reads > 100, $sformatf("ram_1p %0dx%0d too few reads", DEPTH, WIDTH));
endmodule

// Two-port RAM against an array model, read-during-write gives the old word.
module tb_ram_1r1w_check #(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done
);
  import tb_common_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit expect_valid = 0;
  logic [WIDTH-1:0] expect_data;
  int unsigned reads = 0;
  int unsigned collisions = 0;

  tdy_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  always @(negedge i_clk) begin
    we    <= i_rst_n && ($urandom_range(99) < 60);
    waddr <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
    re    <= i_rst_n && ($urandom_range(99) < 60);
    raddr <= ($urandom_range(9) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
  end

  always @(posedge i_clk) begin
    if (expect_valid) begin
      check(rdata == expect_data, $sformatf("ram_1r1w %0dx%0d read", DEPTH, WIDTH));
      reads++;
    end
    expect_valid <= 0;
    if (re && written[raddr]) begin
      expect_valid <= 1;
      expect_data  <= model[raddr];
      if (we && waddr == raddr) collisions++;
    end
    if (we) begin
      model[waddr]   <= wdata;
      written[waddr] <= 1;
    end
  end

  always @(posedge i_done) begin
    check(reads > 100, $sformatf("ram_1r1w %0dx%0d too few reads", DEPTH, WIDTH));
    check(collisions > 0, $sformatf("ram_1r1w %0dx%0d no read-during-write", DEPTH, WIDTH));
  end
endmodule

module tb_common;
  import tb_common_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 0;
  logic rst_n = 0;
  logic done = 0;

  always #5 clk = ~clk;

  // FIFOS
  tb_fifo_check #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_1 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_fifo_check #(
      .WIDTH(16),
      .DEPTH(3)
  ) u_fifo_3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_fifo_check #(
      .WIDTH(32),
      .DEPTH(4),
      .PUSH_PCT(70),
      .POP_PCT(40)
  ) u_fifo_4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_fifo_check #(
      .WIDTH(33),
      .DEPTH(5),
      .PUSH_PCT(40),
      .POP_PCT(70)
  ) u_fifo_5 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_fifo_check #(
      .WIDTH(64),
      .DEPTH(16),
      .PUSH_PCT(55),
      .POP_PCT(50)
  ) u_fifo_16 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );

  // RAM FIFOS
  tb_fifo_check #(
      .WIDTH(163),
      .DEPTH(32),
      .RAM  (1)
  ) u_fifo_ram_32 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_fifo_check #(
      .WIDTH(20),
      .DEPTH(5),
      .PUSH_PCT(40),
      .POP_PCT(70),
      .RAM(1)
  ) u_fifo_ram_5 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_fifo_check #(
      .WIDTH(100),
      .DEPTH(150),
      .PUSH_PCT(90),
      .POP_PCT(20),
      .RAM(1)
  ) u_fifo_ram_150 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );

  // SINGLE-PORT RAMS
  tb_ram_1p_check #(
      .WIDTH(256),
      .DEPTH(512)
  ) u_ram_1p_replay (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_ram_1p_check #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_ram_1p_wide (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_ram_1p_check #(
      .WIDTH(48),
      .DEPTH(200)
  ) u_ram_1p_narrow (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_ram_1p_check #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_ram_1p_flops (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );

  // TWO-PORT RAMS
  tb_ram_1r1w_check #(
      .WIDTH(512),
      .DEPTH(32)
  ) u_ram_1r1w_pfifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_ram_1r1w_check #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_ram_1r1w_cpl (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(200)
  ) u_ram_1r1w_deep (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );
  tb_ram_1r1w_check #(
      .WIDTH(64),
      .DEPTH(8)
  ) u_ram_1r1w_flops (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_done (done)
  );

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (CYCLES) @(posedge clk);
    rst_n <= 0;
    done  <= 1;
    repeat (2) @(posedge clk);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_common failed");
    $finish;
  end
  // CYCLE WATCHDOG
  tb_watchdog u_watchdog (.clk(clk));

endmodule
