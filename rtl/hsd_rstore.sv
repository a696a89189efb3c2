// R of each channel group, held until the group's last RE is dispatched.
module hsd_rstore
  import hsd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                qr_rstore_valid,
    output logic                rstore_qr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the upper triangle of R and the real part of its diagonal are stored.
    input  rentry_t             qr_rstore_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                dispatch_rstore_rd_en,
    input  logic    [GRP_W-1:0] dispatch_rstore_rd_grp,
    output rentry_t             rstore_dispatch_rd_data,
    input  logic                dispatch_rstore_release,
    input  logic    [GRP_W-1:0] dispatch_rstore_release_grp
);

  localparam int unsigned NUM_OFF = MAX_LAYERS * (MAX_LAYERS - 1) / 2;

  // Stored form of one entry, the diagonal without its zero imaginary part
  typedef struct packed {
    logic [GRP_W-1:0] grp;
    logic [2:0] layers;
    logic [3:0] sh;
    order_t order;
    logic [MAX_LAYERS-1:0] zdiag;
    r_part_t [MAX_LAYERS-1:0] diag;
    r_cplx_t [NUM_OFF-1:0] off;
  } stored_t;

  localparam int unsigned STORED_W = $bits(stored_t);

  function automatic int unsigned off_index(input int unsigned row, input int unsigned col);
    return row * (2 * MAX_LAYERS - row - 1) / 2 + col - row - 1;
  endfunction

  logic run_q;
  logic [RSTORE_ENTRIES-1:0] held_q;
  logic write_fire;
  stored_t write_entry;
  stored_t read_entry;

  // OWNERSHIP
  assign rstore_qr_ready = run_q && !held_q[qr_rstore_entry.grp];
  assign write_fire = qr_rstore_valid && rstore_qr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      held_q <= '0;
    end else begin
      run_q <= 1'b1;
      for (int unsigned g = 0; g < RSTORE_ENTRIES; g++) begin
        if (write_fire && qr_rstore_entry.grp == GRP_W'(g)) begin
          held_q[g] <= 1'b1;
        end else if (dispatch_rstore_release && dispatch_rstore_release_grp == GRP_W'(g)) begin
          held_q[g] <= 1'b0;
        end
      end
    end
  end

  // PACKING
  always_comb begin
    write_entry.grp = qr_rstore_entry.grp;
    write_entry.layers = qr_rstore_entry.layers;
    write_entry.sh = qr_rstore_entry.sh;
    write_entry.order = qr_rstore_entry.order;
    write_entry.zdiag = qr_rstore_entry.zdiag;
    write_entry.off = '0;
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      write_entry.diag[k] = qr_rstore_entry.r[k][k].re;
      for (int unsigned j = k + 1; j < MAX_LAYERS; j++) begin
        write_entry.off[off_index(k, j)] = qr_rstore_entry.r[k][j];
      end
    end
  end

  always_comb begin
    rstore_dispatch_rd_data.grp = read_entry.grp;
    rstore_dispatch_rd_data.layers = read_entry.layers;
    rstore_dispatch_rd_data.sh = read_entry.sh;
    rstore_dispatch_rd_data.order = read_entry.order;
    rstore_dispatch_rd_data.zdiag = read_entry.zdiag;
    rstore_dispatch_rd_data.r = '0;
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      rstore_dispatch_rd_data.r[k][k].re = read_entry.diag[k];
      for (int unsigned j = k + 1; j < MAX_LAYERS; j++) begin
        rstore_dispatch_rd_data.r[k][j] = read_entry.off[off_index(k, j)];
      end
    end
  end

  // STORAGE
  hsd_ram_1r1w #(
      .WIDTH(STORED_W),
      .DEPTH(RSTORE_ENTRIES)
  ) u_ram (
      .clk  (clk),
      .we   (write_fire),
      .waddr(qr_rstore_entry.grp),
      .wdata(write_entry),
      .re   (dispatch_rstore_rd_en),
      .raddr(dispatch_rstore_rd_grp),
      .rdata(read_entry)
  );

endmodule
