// Demapper output dealt to the per-stream deinterleavers by stream index
module dvr_llr_split
  import dvr_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    dvr_llr_if.dst llr_in,
    dvr_llr_if.src llr_out[NUM_STREAMS]
);

  logic [NUM_STREAMS-1:0] ready;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    assign llr_out[s].valid = llr_in.valid && int'(llr_in.stream) == s;
    assign llr_out[s].data = llr_in.data;
    assign llr_out[s].modulation = llr_in.modulation;
    assign llr_out[s].stream = llr_in.stream;
    assign llr_out[s].last = llr_in.last;
    assign llr_out[s].tag = llr_in.tag;
    assign ready[s] = llr_out[s].ready && int'(llr_in.stream) == s;
  end

  assign llr_in.ready = |ready;

endmodule
