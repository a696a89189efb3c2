// Completion records of the engine's contexts, held in a register file until the LLR unit takes them.
module hsd_engine_done
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // A finished context hands over its RE in its stage 1
    input  logic                          engine_done_flush_valid,
    output logic                          done_engine_flush_ready,
    input  logic        [      CTX_W-1:0] engine_done_ctx,
    input  eng_done_t                     engine_done_record,       // lam before the radius clip
    input  level_dist_t                   engine_done_lam,
    input  level_bits_t                   engine_done_ml_bits,
    input  dist_t       [MAX_SPHERES-1:0] engine_done_sphere,

    // LLR unit
    output logic      engine_llr_valid,
    input  logic      llr_engine_ready,
    output eng_done_t engine_llr_done
);

  logic [NUM_CTX-1:0] held_q;  // written and not yet read out
  logic out_valid_q;
  logic read;
  logic [CTX_W-1:0] read_ctx;
  eng_done_t record;
  level_dist_t level_lam;

  // An adaptive radius clips each reached counter distance to its sphere
  always_comb begin
    logic [2:0] mode;
    mode = engine_done_record.tag.cfg.radius_mode;
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        level_lam[k][q] = engine_done_lam[k][q];
        if (mode > RADIUS_FIXED && engine_done_lam[k][q] != DMAX) begin
          level_lam[k][q] =
              dist_min(engine_done_lam[k][q], engine_done_sphere[sphere_of(mode, k, q)]);
        end
      end
    end
  end

  // Level-indexed bits are packed as k Qm + q. A budgeted RE that counted a
  // node past its average budget searched under the tail rule.
  always_comb begin
    record = engine_done_record;
    record.tail = !engine_done_record.tag.cfg.unlimited
        && engine_done_record.nodes > nodes_t'(engine_done_record.tag.cfg.avg);
    record.ml_bits = '0;
    record.lam = {MAX_BITS{DMAX}};
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        case (engine_done_record.tag.cfg.qm)
          4'd2: begin
            if (q < 2) begin
              record.ml_bits[k*2+q] = engine_done_ml_bits[k][q];
              record.lam[k*2+q] = level_lam[k][q];
            end
          end
          4'd4: begin
            if (q < 4) begin
              record.ml_bits[k*4+q] = engine_done_ml_bits[k][q];
              record.lam[k*4+q] = level_lam[k][q];
            end
          end
          4'd6: begin
            if (q < 6) begin
              record.ml_bits[k*6+q] = engine_done_ml_bits[k][q];
              record.lam[k*6+q] = level_lam[k][q];
            end
          end
          default: begin
            record.ml_bits[k*8+q] = engine_done_ml_bits[k][q];
            record.lam[k*8+q] = level_lam[k][q];
          end
        endcase
      end
    end
  end

  // A context's entry is free once its last record has been read out
  assign done_engine_flush_ready = !held_q[engine_done_ctx];

  // READ OUT
  // The read data stays on the port until the LLR unit takes it, and the
  // next held entry is read in that same cycle.
  always_comb begin
    read_ctx = '0;
    for (int c = int'(NUM_CTX) - 1; c >= 0; c--) begin
      if (held_q[c]) read_ctx = CTX_W'(c);
    end
  end

  assign read = |held_q && (!out_valid_q || llr_engine_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (engine_done_flush_valid && done_engine_flush_ready && engine_done_ctx == CTX_W'(c)) begin
          held_q[c] <= 1'b1;
        end else if (read && read_ctx == CTX_W'(c)) begin
          held_q[c] <= 1'b0;
        end
      end
      if (read) begin
        out_valid_q <= 1'b1;
      end else if (llr_engine_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  hsd_ram_1r1w #(
      .WIDTH($bits(eng_done_t)),
      .DEPTH(NUM_CTX)
  ) u_records (
      .clk  (clk),
      .we   (engine_done_flush_valid && done_engine_flush_ready),
      .waddr(engine_done_ctx),
      .wdata(record),
      .re   (read),
      .raddr(read_ctx),
      .rdata(engine_llr_done)
  );

  assign engine_llr_valid = out_valid_q;

endmodule
