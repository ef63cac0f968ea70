// Types of the polar encoder and its codeword stream.
package gsk_enc_pkg;

  localparam int unsigned CyclesW = 16;
  localparam int unsigned StatusW = 8;
  localparam int unsigned CwKeepW = gsk_pkg::CwDataW / 8;

  // One beat of the codeword stream
  typedef struct packed {
    logic [gsk_pkg::CwDataW-1:0] data;
    logic [CwKeepW-1:0]          keep;
    logic                        last;
    logic                        aborted;
    logic [gsk_pkg::JobTagW-1:0] tag;
  } gsk_cw_beat_t;

  // Completion of one encode job, in dispatch order
  typedef struct packed {
    logic                     ring;
    logic [gsk_pkg::SeqW-1:0] seq;
    logic [StatusW-1:0]       status;
    logic [CyclesW-1:0]       cycles;
  } gsk_enc_done_t;

endpackage
