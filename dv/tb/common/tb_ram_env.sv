// qph_ram_1p and qph_ram_1r1w environment: random reads and writes against a
// reference array; read data one cycle after the request and held otherwise;
// the two-port RAM returns the old word when reading the address written

module tb_ram_env (
    input  bit   en,
    output logic done
);
  import tb_common_pkg::*;

  localparam int P = 3077;

  logic clk = 1'b0;
  logic [6:0] fin;
  logic main_done = 1'b0;

  assign done = main_done;

  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(16),
      .TWO_PORT(1'b0)
  ) u_1p_a (
      .clk,
      .en,
      .fin(fin[0])
  );
  tb_ram_check #(
      .DEPTH(48),
      .WIDTH(9),
      .TWO_PORT(1'b0)
  ) u_1p_b (
      .clk,
      .en,
      .fin(fin[1])
  );
  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(16),
      .TWO_PORT(1'b1)
  ) u_2p_a (
      .clk,
      .en,
      .fin(fin[2])
  );
  tb_ram_check #(
      .DEPTH(40),
      .WIDTH(7),
      .TWO_PORT(1'b1)
  ) u_2p_b (
      .clk,
      .en,
      .fin(fin[3])
  );

  // Sizes that the wrappers build from macros
  tb_ram_check #(
      .DEPTH(741),
      .WIDTH(40),
      .TWO_PORT(1'b0)
  ) u_1p_macro_wide (
      .clk,
      .en,
      .fin(fin[4])
  );
  tb_ram_check #(
      .DEPTH(741),
      .WIDTH(8),
      .TWO_PORT(1'b0)
  ) u_1p_macro_narrow (
      .clk,
      .en,
      .fin(fin[5])
  );
  tb_ram_check #(
      .DEPTH(64),
      .WIDTH(74),
      .TWO_PORT(1'b1)
  ) u_2p_macro (
      .clk,
      .en,
      .fin(fin[6])
  );

  initial begin
    wait (en);
    fork
      forever #(P / 2) clk = ~clk;
    join_none
    wait (&fin);
    repeat (2) @(posedge clk);
    main_done = 1'b1;
  end

endmodule

module tb_ram_check #(
    parameter int DEPTH    = 64,
    parameter int WIDTH    = 16,
    parameter bit TWO_PORT = 1'b0
) (
    input  logic clk,
    input  bit   en,
    output logic fin
);
  import tb_common_pkg::*;

  localparam int AW = $clog2(DEPTH);

  logic en_1p = 1'b0, we = 1'b0, rd_en = 1'b0, wr_en = 1'b0;
  logic [AW-1:0] addr = '0, rd_addr = '0, wr_addr = '0;
  logic [WIDTH-1:0] wdata = '0, rdata;

  if (TWO_PORT) begin : g_2p
    qph_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i    (clk),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rdata),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wdata)
    );
  end else begin : g_1p
    qph_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i  (clk),
        .en_i   (en_1p),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] exp_data;
  bit exp_known = 1'b0;
  int unsigned cycles = 0, reads = 0, collisions = 0;
  logic [AW-1:0] next_rd;

  initial fin = 1'b0;

  always @(posedge clk) begin
    if (en && cycles < 20000) begin
      // Read data of the previous cycle's read, or held
      if (exp_known)
        check(
            rdata == exp_data, $sformatf(
            "ram %0dx%0d two-port %0d: read %h expected %h", DEPTH, WIDTH, TWO_PORT, rdata, exp_data
            ));
      // The access sampled at this edge
      if (TWO_PORT) begin
        if (rd_en) begin
          exp_known = known[rd_addr];
          exp_data  = ref_mem[rd_addr];
          reads++;
          if (wr_en && wr_addr == rd_addr) collisions++;
        end
        if (wr_en) begin
          ref_mem[wr_addr] = wdata;
          known[wr_addr]   = 1'b1;
        end
      end else if (en_1p) begin
        if (we) begin
          ref_mem[addr] = wdata;
          known[addr]   = 1'b1;
        end else begin
          exp_known = known[addr];
          exp_data  = ref_mem[addr];
          reads++;
        end
      end
      // Next access
      en_1p <= $urandom_range(3) != 0;
      we <= $urandom_range(1);
      addr <= AW'($urandom_range(DEPTH - 1));
      rd_en <= $urandom_range(3) != 0;
      wr_en <= $urandom_range(1);
      next_rd = AW'($urandom_range(DEPTH - 1));
      rd_addr <= next_rd;
      wr_addr <= ($urandom_range(2) == 0) ? next_rd : AW'($urandom_range(DEPTH - 1));
      wdata   <= WIDTH > 32 ? WIDTH'({$urandom(), $urandom(), $urandom()}) : WIDTH'($urandom());
      cycles++;
      if (cycles == 20000) begin
        $display("ram %0dx%0d two-port %0d: %0d reads checked, %0d same-address", DEPTH, WIDTH,
                 TWO_PORT, reads, collisions);
        fin <= 1'b1;
      end
    end
  end

endmodule
