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
    input  level_cost_t                   engine_done_cost,
    input  level_bits_t                   engine_done_prefer,

    // LLR unit
    output logic                  engine_llr_valid,
    output logic      [AGE_W-1:0] engine_llr_age,
    input  logic                  llr_engine_grant,
    output eng_done_t             engine_llr_done
);

  logic [NUM_CTX-1:0] held_q;  // written and not yet read out
  age_t [NUM_CTX-1:0] age_q;
  logic write;
  logic [NUM_CTX-1:0] held_next;
  age_t [NUM_CTX-1:0] age_next;
  logic [NUM_CTX-1:0] oldest;
  logic [CTX_W-1:0] oldest_ctx;
  logic offer_valid_q;
  logic [CTX_W-1:0] offer_ctx_q;
  age_t offer_age_q;
  eng_done_t record;
  level_dist_t level_lam;

  // An adaptive radius clips each reached counter distance to its sphere. In
  // a soft RE with extrinsic output the sphere moves by the bit's cost.
  always_comb begin
    logic [2:0] mode;
    logic extrinsic;
    mode = engine_done_record.tag.cfg.radius_mode;
    extrinsic = engine_done_record.tag.cfg.soft_en && !engine_done_record.tag.cfg.post;
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        dist_t sphere;
        sphere = engine_done_sphere[sphere_of(mode, k, q)];
        if (extrinsic) begin
          sphere = soft_sphere(
            engine_done_record.d_ml,
            sphere,
            engine_done_cost[k][q],
            engine_done_ml_bits[k][q] == engine_done_prefer[k][q]
          );
        end
        level_lam[k][q] = engine_done_lam[k][q];
        if (mode > RADIUS_FIXED && engine_done_lam[k][q] != DMAX) begin
          level_lam[k][q] = dist_min(engine_done_lam[k][q], sphere);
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
    record.cost = '0;
    record.prefer = '0;
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        case (engine_done_record.tag.cfg.qm)
          4'd2: begin
            if (q < 2) begin
              record.ml_bits[k*2+q] = engine_done_ml_bits[k][q];
              record.lam[k*2+q] = level_lam[k][q];
              record.cost[k*2+q] = engine_done_cost[k][q];
              record.prefer[k*2+q] = engine_done_prefer[k][q];
            end
          end
          4'd4: begin
            if (q < 4) begin
              record.ml_bits[k*4+q] = engine_done_ml_bits[k][q];
              record.lam[k*4+q] = level_lam[k][q];
              record.cost[k*4+q] = engine_done_cost[k][q];
              record.prefer[k*4+q] = engine_done_prefer[k][q];
            end
          end
          4'd6: begin
            if (q < 6) begin
              record.ml_bits[k*6+q] = engine_done_ml_bits[k][q];
              record.lam[k*6+q] = level_lam[k][q];
              record.cost[k*6+q] = engine_done_cost[k][q];
              record.prefer[k*6+q] = engine_done_prefer[k][q];
            end
          end
          default: begin
            record.ml_bits[k*8+q] = engine_done_ml_bits[k][q];
            record.lam[k*8+q] = level_lam[k][q];
            record.cost[k*8+q] = engine_done_cost[k][q];
            record.prefer[k*8+q] = engine_done_prefer[k][q];
          end
        endcase
      end
    end
  end

  // A context's entry is free once its last record has been read out
  assign done_engine_flush_ready = !held_q[engine_done_ctx];
  assign write = engine_done_flush_valid && done_engine_flush_ready;

  // HELD STATE
  // A grant reads the entry offered in its cycle, which is never the entry
  // written in that cycle, because a written entry was free.
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      held_next[c] = held_q[c] && !(llr_engine_grant && offer_ctx_q == CTX_W'(c));
      age_next[c]  = age_q[c];
      if (write && engine_done_ctx == CTX_W'(c)) begin
        held_next[c] = 1'b1;
        age_next[c]  = engine_done_record.tag.seq[AGE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      age_q[engine_done_ctx] <= engine_done_record.tag.seq[AGE_W-1:0];
    end
  end

  // OLDEST HELD ENTRY
  // Ages that are older than each other count as equal, and the lower
  // context goes first, so exactly one held entry is the oldest.
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      oldest[c] = held_next[c];
      for (int d = 0; d < int'(NUM_CTX); d++) begin
        logic d_older;
        logic c_older;
        d_older = age_older(age_next[d], age_next[c]);
        c_older = age_older(age_next[c], age_next[d]);
        if (d < c && held_next[d] && (d_older || !c_older)) begin
          oldest[c] = 1'b0;
        end
        if (d > c && held_next[d] && d_older && !c_older) begin
          oldest[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    oldest_ctx = '0;
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (oldest[c]) oldest_ctx = CTX_W'(c);
    end
  end

  // OFFER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_ctx_q   <= '0;
      offer_age_q   <= '0;
    end else begin
      offer_valid_q <= |held_next;
      offer_ctx_q   <= oldest_ctx;
      offer_age_q   <= age_next[oldest_ctx];
    end
  end

  assign engine_llr_valid = offer_valid_q;
  assign engine_llr_age   = offer_age_q;

  // READ OUT
  // The record is on the port in the cycle after the grant.
  hsd_ram_1r1w #(
      .WIDTH($bits(eng_done_t)),
      .DEPTH(NUM_CTX)
  ) u_records (
      .clk  (clk),
      .we   (write),
      .waddr(engine_done_ctx),
      .wdata(record),
      .re   (llr_engine_grant),
      .raddr(offer_ctx_q),
      .rdata(engine_llr_done)
  );

endmodule
