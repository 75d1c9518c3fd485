// =============================================================================
// aq_seq_job_sat_prove.sv  Record SATURATED flag proof for the job harness
// =============================================================================

module aq_seq_job_sat_prove (
    input logic clk,
    input logic rst_n,
    input logic job_fire,
    input logic rec_fire,
    input logic rec_valid,
    input logic flag,
    input logic in_result,
    input logic in_record,
    input logic detect_result_valid,
    input logic loop_saturated,
    input logic detect_saturated,
    input logic record_fill,
    input logic fill_saturated
);

  logic result_saturated;

  // Saturation given with the detect result
  always_ff @(posedge clk) begin
    if (!rst_n || job_fire || rec_fire) begin
      result_saturated <= 1'b0;
    end else if (in_result && detect_result_valid) begin
      result_saturated <= loop_saturated || detect_saturated;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rec_valid) assert (flag == result_saturated);

      // Induction helpers
      if (record_fill) assert (fill_saturated == result_saturated);
      if (in_record && !record_fill) assert (flag == result_saturated);
      if (!in_result && !in_record) assert (!result_saturated);
    end
  end

endmodule

bind aq_seq_job_prove aq_seq_job_sat_prove u_sat_prove (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_fire           (job_fire),
    .rec_fire           (rec_fire),
    .rec_valid          (rec_valid),
    .flag               (rec_data[0][8+FLAG_SATURATED]),
    .in_result          (in_result),
    .in_record          (in_record),
    .detect_result_valid(detect_result_valid),
    .loop_saturated     (loop_saturated),
    .detect_saturated   (detect_saturated),
    .record_fill        (u_job.record_fill),
    .fill_saturated     (u_job.fill_saturated)
);
