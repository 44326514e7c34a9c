// Termination metrics

module ftd_siso_term (
    clk,
    rst_n,
    ftd_seq_term_start,
    ftd_bm_tail,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_siso_term_done,
    busy,
    term_metrics_c1,
    term_metrics_c2
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_seq_term_start;
  input wire [FTD_SISO_TAIL_BUS_W-1:0] ftd_bm_tail;
  // verilator lint_off UNUSEDSIGNAL
  // Tail steps take only the a = 0 branches
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  // verilator lint_on UNUSEDSIGNAL
  output reg ftd_siso_term_done;
  output reg busy;
  output reg [FTD_SM_VEC_W-1:0] term_metrics_c1;
  output reg [FTD_SM_VEC_W-1:0] term_metrics_c2;

  localparam [FTD_SISO_TERM_COUNT_W-1:0] LAST_COUNT = {FTD_SISO_TERM_COUNT_W{1'b1}};

  reg [FTD_SISO_TERM_COUNT_W-1:0] count;
  wire constituent;
  wire [FTD_SISO_TAIL_STEP_W-1:0] tail_step;
  wire first_step;
  // verilator lint_off UNUSEDSIGNAL
  // Shifting in a zero reaches the even states only
  wire [FTD_LABELS_W-1:0] labels;
  wire [FTD_SM_VEC_W-1:0] previous;
  // verilator lint_on UNUSEDSIGNAL
  wire [FTD_SM_VEC_W-1:0] updated;

  // Run constituent 1 then 2, tail steps 3 down to 0
  assign constituent = count[FTD_SISO_TERM_COUNT_W-1];
  assign tail_step = ~count[FTD_SISO_TAIL_STEP_W-1:0];
  assign first_step = (count[FTD_SISO_TAIL_STEP_W-1:0] == {FTD_SISO_TAIL_STEP_W{1'b0}});
  assign labels = constituent ? ftd_csr_labels_b : ftd_csr_labels_a;
  assign previous = constituent ? term_metrics_c2 : term_metrics_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      count <= {FTD_SISO_TERM_COUNT_W{1'b0}};
      ftd_siso_term_done <= 1'b0;
    end else begin
      ftd_siso_term_done <= busy && (count == LAST_COUNT);
      if (ftd_seq_term_start && !busy) begin
        busy  <= 1'b1;
        count <= {FTD_SISO_TERM_COUNT_W{1'b0}};
      end else if (busy) begin
        count <= count + 1'b1;
        if (count == LAST_COUNT) begin
          busy <= 1'b0;
        end
      end
    end
  end

  // Pick the tail values of this step
  localparam [FTD_SISO_TAIL_INDEX_W-1:0] VALUE_STEP = FTD_LLR_W[FTD_SISO_TAIL_INDEX_W-1:0];
  localparam integer FIELD_PAD_W = FTD_SISO_TAIL_INDEX_W - 1 - 2 * FTD_SISO_TAIL_STEP_W;
  wire [FTD_SISO_TAIL_INDEX_W-1:0] field;
  wire [FTD_SISO_TAIL_INDEX_W-1:0] field_r1;
  wire [FTD_SISO_TAIL_INDEX_W-1:0] field_r2;
  wire [FTD_SISO_TAIL_INDEX_W-1:0] field_r3;
  wire [FTD_LLR_W-1:0] rs;
  wire [FTD_LLR_W-1:0] r1;
  wire [FTD_LLR_W-1:0] r2;
  wire [FTD_LLR_W-1:0] r3;
  wire signed [FTD_SISO_GAMMA_W-1:0] rs_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] r1_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] r2_ext;
  wire signed [FTD_SISO_GAMMA_W-1:0] r3_ext;

  assign field = {{FIELD_PAD_W{1'b0}}, constituent, tail_step, {FTD_SISO_TAIL_STEP_W{1'b0}}} *
      VALUE_STEP;
  assign field_r1 = field + VALUE_STEP;
  assign field_r2 = field_r1 + VALUE_STEP;
  assign field_r3 = field_r2 + VALUE_STEP;
  assign rs = ftd_bm_tail[field+:FTD_LLR_W];
  assign r1 = ftd_bm_tail[field_r1+:FTD_LLR_W];
  assign r2 = ftd_bm_tail[field_r2+:FTD_LLR_W];
  assign r3 = ftd_bm_tail[field_r3+:FTD_LLR_W];
  assign rs_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {rs[FTD_LLR_W-1]}}, rs};
  assign r1_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {r1[FTD_LLR_W-1]}}, r1};
  assign r2_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {r2[FTD_LLR_W-1]}}, r2};
  assign r3_ext = {{(FTD_SISO_GAMMA_W - FTD_LLR_W) {r3[FTD_LLR_W-1]}}, r3};

  // T_t(s) = T_t+1(2s mod 16) + gamma_t(s, 0)
  genvar state;
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_state
      localparam integer NEXT = (2 * state) % FTD_STATES;
      wire [FTD_LABEL_W-1:0] label;
      wire signed [FTD_SISO_GAMMA_W-1:0] gamma;
      wire [FTD_SM_W-1:0] gamma_ext;
      wire [FTD_SM_W-1:0] base;

      assign label = labels[2*state*FTD_LABEL_W+:FTD_LABEL_W];
      assign gamma = (label[3] ? -rs_ext : rs_ext) + (label[2] ? -r1_ext : r1_ext) +
          (label[1] ? -r2_ext : r2_ext) + (label[0] ? -r3_ext : r3_ext);
      assign gamma_ext = {{(FTD_SM_W - FTD_SISO_GAMMA_W) {gamma[FTD_SISO_GAMMA_W-1]}}, gamma};
      assign base = first_step ? {FTD_SM_W{1'b0}} : previous[NEXT*FTD_SM_W+:FTD_SM_W];
      assign updated[state*FTD_SM_W+:FTD_SM_W] = base + gamma_ext;
    end
  endgenerate

  always @(posedge clk) begin
    if (busy && !constituent) begin
      term_metrics_c1 <= updated;
    end
    if (busy && constituent) begin
      term_metrics_c2 <= updated;
    end
  end

endmodule
