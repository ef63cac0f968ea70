// Candidate-table entry checks of one read beat, with the first failing entry of each check.
module gsk_host_table #(
    localparam int unsigned BeatW = gsk_pkg::AxiDataW,
    localparam int unsigned WordW = gsk_host_pkg::WordW,
    localparam int unsigned EntriesPerBeat = BeatW / WordW,
    localparam int unsigned TableBeatW = 5,
    localparam int unsigned CandW = gsk_pkg::CandW,
    localparam int unsigned CandCountW = gsk_pkg::CandCountW,
    localparam int unsigned CceW = gsk_pkg::CceW,
    localparam int unsigned MaxAlLog2 = 4
) (
    input  logic [         BeatW-1:0]                data_i,
    input  logic [    TableBeatW-1:0]                beat_i,
    input  logic [    CandCountW-1:0]                cand_count_i,
    input  logic [          CceW-1:0]                region_cces_i,
    input  logic [               7:0]                max_a_i,
    output logic [EntriesPerBeat-1:0]                in_job_o,
    output logic [EntriesPerBeat-1:0][    CandW-1:0] index_o,
    output logic [EntriesPerBeat-1:0][     CceW-1:0] start_o,
    output logic [EntriesPerBeat-1:0][MaxAlLog2-1:0] al_log2_o,
    output logic                                     agg_hit_o,
    output logic [         CandW-1:0]                agg_first_o,
    output logic                                     range_hit_o,
    output logic [         CandW-1:0]                range_first_o,
    output logic                                     align_hit_o,
    output logic [         CandW-1:0]                align_first_o,
    output logic                                     ke_hit_o,
    output logic [         CandW-1:0]                ke_first_o
);

  import gsk_host_pkg::*;

  localparam int unsigned DciCrcLen = gsk_pkg::DciCrcLen;
  localparam int unsigned CceLlrs = gsk_pkg::LlrPerCce;

  // ENTRY CHECKS
  logic [EntriesPerBeat-1:0] bad_agg;
  logic [EntriesPerBeat-1:0] bad_range;
  logic [EntriesPerBeat-1:0] bad_align;
  logic [EntriesPerBeat-1:0] bad_ke;

  always_comb begin
    for (int unsigned slot = 0; slot < EntriesPerBeat; slot++) begin
      logic [7:0] level;
      level = data_i[WordW*slot+8+:8];
      start_o[slot] = data_i[WordW*slot+:8];
      index_o[slot] = CandW'(beat_i) * CandW'(EntriesPerBeat) + CandW'(slot);
      in_job_o[slot] = ((CandW + 1)'(beat_i) * (CandW + 1)'(EntriesPerBeat) + (CandW + 1)'(slot))
          < (CandW + 1)'(cand_count_i);
      al_log2_o[slot] = MaxAlLog2'(level_code(level).log2);
      bad_agg[slot] = !level_code(level).legal;
      bad_range[slot] = !bad_agg[slot] && ((9'(start_o[slot]) + 9'(level)) > 9'(region_cces_i));
      bad_align[slot] = !bad_agg[slot] && ((start_o[slot] & (level - 8'd1)) != '0);
      bad_ke[slot] = !bad_agg[slot] &&
          ((13'(max_a_i) + 13'(DciCrcLen)) > (13'(CceLlrs) << al_log2_o[slot]));
    end
  end

  // FIRST FAILING SLOT
  typedef struct packed {
    logic             hit;
    logic [CandW-1:0] index;
  } first_t;

  function automatic first_t first_slot(input logic [EntriesPerBeat-1:0] bad,
                                        input logic [EntriesPerBeat-1:0][CandW-1:0] index);
    first_t result;
    result = '0;
    for (int slot = EntriesPerBeat - 1; slot >= 0; slot--) begin
      if (bad[slot]) begin
        result.hit   = 1'b1;
        result.index = index[slot];
      end
    end
    return result;
  endfunction

  first_t first_agg;
  first_t first_range;
  first_t first_align;
  first_t first_ke;

  assign first_agg     = first_slot(bad_agg & in_job_o, index_o);
  assign first_range   = first_slot(bad_range & in_job_o, index_o);
  assign first_align   = first_slot(bad_align & in_job_o, index_o);
  assign first_ke      = first_slot(bad_ke & in_job_o, index_o);

  assign agg_hit_o     = first_agg.hit;
  assign agg_first_o   = first_agg.index;
  assign range_hit_o   = first_range.hit;
  assign range_first_o = first_range.index;
  assign align_hit_o   = first_align.hit;
  assign align_first_o = first_align.index;
  assign ke_hit_o      = first_ke.hit;
  assign ke_first_o    = first_ke.index;

endmodule
