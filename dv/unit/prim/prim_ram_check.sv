// RAM wrapper checker against an associative-array model

module prim_ram_check #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    parameter bit OnePort = 1'b0,
    parameter bit ForceMacro = 1'b0,
    parameter int unsigned Cycles = 10000,
    parameter logic [63:0] Seed = 64'h1
) (
    input logic clk_i
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned NumHot = 4;

  logic req;
  logic we;
  logic re;
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] waddr;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;
  logic [Width-1:0] rdata;

  int passed;
  int failed;
  bit done;
  logic [63:0] rng;

  // Stored bits and which of them have been written
  logic [Width-1:0] model_data[int unsigned];
  logic [Width-1:0] model_known[int unsigned];
  logic [Width-1:0] expect_data;
  logic [Width-1:0] expect_known;

  if (OnePort) begin : gen_1p
    hf_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end else begin : gen_1r1w
    hf_ram_1r1w #(
        .Depth     (Depth),
        .Width     (Width),
        .ForceMacro(ForceMacro)
    ) u_dut (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .wmask_i(wmask),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end

  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      word = (word << 32) | Width'(next_rand());
    end
    return word;
  endfunction

  // Mix full, empty, sparse and random masks
  function automatic logic [Width-1:0] random_mask();
    case (next_rand() % 4)
      0: return '1;
      1: return random_word() & random_word();
      2: return random_word();
      default: return (next_rand() % 8 == 0) ? '0 : random_word() | random_word();
    endcase
  endfunction

  function automatic logic [AddrW-1:0] random_addr(input logic [AddrW-1:0] hot[NumHot]);
    if (next_rand() % 100 < 40) return hot[next_rand()%NumHot];
    return AddrW'(next_rand() % Depth);
  endfunction

  function automatic string name();
    return $sformatf("%s %0dx%0d%s", OnePort ? "1p" : "1r1w", Depth, Width,
                     ForceMacro ? " macro" : "");
  endfunction

  // Compare the written bits of the last read
  task automatic check_read();
    if (expect_known == '0) begin
      return;
    end else if (((rdata ^ expect_data) & expect_known) == '0) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("prim_ram: %s read mismatch at %0t: got %h want %h known %h", name(), $time,
                 rdata, expect_data, expect_known);
      end
    end
  endtask

  // Sample the model at the read address before this cycle's write
  task automatic expect_read(input logic [AddrW-1:0] read_addr);
    if (model_known.exists(int'(read_addr))) begin
      expect_data  = model_data[int'(read_addr)];
      expect_known = model_known[int'(read_addr)];
    end else begin
      expect_data  = '0;
      expect_known = '0;
    end
  endtask

  task automatic model_write(input logic [AddrW-1:0] write_addr, input logic [Width-1:0] data,
                             input logic [Width-1:0] mask);
    int unsigned key;
    key = int'(write_addr);
    if (!model_known.exists(key)) begin
      model_data[key]  = '0;
      model_known[key] = '0;
    end
    model_data[key]  = (model_data[key] & ~mask) | (data & mask);
    model_known[key] = model_known[key] | mask;
  endtask

  initial begin
    logic [AddrW-1:0] hot[NumHot];
    logic [AddrW-1:0] last_waddr;
    int unsigned reads;
    int unsigned collisions;
    rng = Seed;
    passed = 0;
    failed = 0;
    done = 1'b0;
    reads = 0;
    collisions = 0;
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
    last_waddr = '0;
    expect_data = '0;
    expect_known = '0;

    // Keep tile edges and the last word in the hot set
    hot[0] = AddrW'(Depth - 1);
    hot[1] = '0;
    hot[2] = AddrW'(next_rand() % Depth);
    hot[3] = AddrW'((Depth > 64) ? 63 : Depth / 2);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check_read();

      wdata = random_word();
      if (OnePort) begin
        req  = (next_rand() % 100) < 80;
        we   = (next_rand() % 100) < 50;
        addr = random_addr(hot);
        if (req && !we) begin
          expect_read(addr);
          reads++;
        end
        if (req && we) model_write(addr, wdata, '1);
      end else begin
        we = (next_rand() % 100) < 55;
        re = (next_rand() % 100) < 60;
        waddr = random_addr(hot);
        wmask = random_mask();
        case (next_rand() % 4)
          0: raddr = waddr;
          1: raddr = last_waddr;
          default: raddr = random_addr(hot);
        endcase
        if (re) begin
          expect_read(raddr);
          reads++;
          if (we && raddr == waddr) collisions++;
        end
        if (we) begin
          model_write(waddr, wdata, wmask);
          last_waddr = waddr;
        end
      end
    end

    @(negedge clk_i);
    check_read();
    req = 1'b0;
    we  = 1'b0;
    re  = 1'b0;
    $display("prim_ram: %s done, %0d reads, %0d same-address, %0d checks, %0d failed", name(),
             reads, collisions, passed + failed, failed);
    done = 1'b1;
  end

endmodule
