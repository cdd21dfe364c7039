// Reference for the buffer and queue testbench: frames, copies and their order.
/* verilator lint_off DECLFILENAME */  // the package's classes share its file
/* verilator lint_off UNUSEDSIGNAL */  // lint does not follow class members used elsewhere
package bufq_ref_pkg;
  import rsp_pkg::*;

  localparam int LISTS = 18;

  class frame_c;
    int                  id;
    int                  port;
    int                  len;
    bit                  err;
    bit                  gen;
    bit                  admitted;
    int                  handle;
    bit                  truncated;
    int                  reports;  // truncation reports to the classifier
    bit                  patched;  // words 1 to 3 written as in patch
    logic         [63:0] patch    [META_WORDS];
    logic         [63:0] meta;
    byte unsigned        data                                             [];
  endclass

  class copy_c;
    int      id;
    frame_c  frame;
    int      egress;
    qclass_e qclass;
    int      prio;
    action_t act;
    bit      received;
    bit      taken;  // taken by the egress reader
    longint  enqueued_at;
  endclass

  class decision_c;
    frame_c  frame;
    bit      cut_through;
    bit      done;
    bit      unreserved;
    int      egress      [$];
    qclass_e qclass      [$];
    int      prio        [$];
    bit      discard     [$];
    bit      convert     [$];
  endclass

  // Scheduling rank of a copy among the lists of its egress.
  function automatic int list_rank(input qclass_e qclass, input int prio);
    unique case (qclass)
      QC_RING:      return 7 - prio;
      QC_LINKLOCAL: return 8;
      QC_GEN:       return 9;
      default:      return 17 - prio;
    endcase
  endfunction

  class bufq_ref;
    frame_c frames[int];
    copy_c  copies[int];
    copy_c  expected    [NUM_PORTS] [LISTS][$];
    int     skipped     [NUM_PORTS];
    int     received    [NUM_PORTS];
    int     enqueued    [NUM_PORTS];
    int     errors;
    string  last_error;

    function void clear();
      frames.delete();
      copies.delete();
      for (int g = 0; g < NUM_PORTS; g++) begin
        for (int l = 0; l < LISTS; l++) begin
          expected[g][l].delete();
        end
        skipped[g]  = 0;
        received[g] = 0;
        enqueued[g] = 0;
      end
    endfunction

    function void fail(input string text);
      errors++;
      last_error = text;
      $display("ERROR %0t: %s", $time, text);
    endfunction

    function void add_copy(input copy_c copy);
      if (copies.exists(copy.id)) begin
        fail($sformatf("copy id %0d reused while outstanding", copy.id));
      end
      copies[copy.id] = copy;
      expected[copy.egress][list_rank(copy.qclass, copy.prio)].push_back(copy);
      enqueued[copy.egress]++;
    endfunction

    // Check one copy as it left egress g, and its place in its list.
    function void receive(input int g, input action_t act, input word_t words[$]);
      copy_c        copy;
      frame_c       frame;
      logic   [4:0] rank;
      int           data_bytes;
      int           first_data;

      if (!copies.exists(int'(act.seq))) begin
        fail($sformatf("egress %0d: unknown copy %0d", g, act.seq));
        return;
      end
      copy  = copies[int'(act.seq)];
      frame = copy.frame;
      if (copy.received) begin
        fail($sformatf("egress %0d: copy %0d sent twice", g, copy.id));
        return;
      end
      copy.received = 1;
      received[g]++;
      if (copy.egress != g) begin
        fail($sformatf("copy %0d for egress %0d left on %0d", copy.id, copy.egress, g));
      end
      if (act != copy.act) begin
        fail($sformatf("egress %0d copy %0d: action differs", g, copy.id));
      end
      if (copy.act.fmt == FMT_DISCARD) begin
        fail($sformatf("egress %0d copy %0d: discarded copy was sent", g, copy.id));
      end

      // Order within the list
      rank = 5'(list_rank(copy.qclass, copy.prio));
      while (expected[g][rank].size() != 0 && expected[g][rank][0] != copy) begin
        if (expected[g][rank][0].act.fmt != FMT_DISCARD) begin
          skipped[g]++;
        end
        copies.delete(expected[g][rank][0].id);
        void'(expected[g][rank].pop_front());
      end
      if (expected[g][rank].size() == 0) begin
        fail($sformatf("egress %0d copy %0d: not in its list", g, copy.id));
      end else begin
        void'(expected[g][rank].pop_front());
      end

      // Metadata
      if (words.size() == 0 || !words[0].sof || !words[0].meta) begin
        fail($sformatf("egress %0d copy %0d: no metadata word first", g, copy.id));
        return;
      end
      if (words[0].data != frame.meta) begin
        fail($sformatf("egress %0d copy %0d: metadata word 0 differs", g, copy.id));
      end
      first_data = copy.act.ptp_convert ? META_WORDS : 1;
      for (int i = 1; i < first_data && i < words.size(); i++) begin
        if (!words[i].meta) begin
          fail($sformatf("egress %0d copy %0d: metadata word %0d not marked", g, copy.id, i));
        end
        if (frame.patched && words[i].data != frame.patch[i]) begin
          fail($sformatf("egress %0d copy %0d: patched word %0d differs", g, copy.id, i));
        end
      end

      // Data
      data_bytes = 0;
      for (int i = first_data; i < words.size(); i++) begin
        int nbytes;
        nbytes = (words[i].eof && words[i].last_bytes != 0) ? int'(words[i].last_bytes) : 8;
        if (words[i].meta || words[i].sof) begin
          fail($sformatf("egress %0d copy %0d: flags on data word %0d", g, copy.id, i));
        end
        for (int b = 0; b < nbytes; b++) begin
          if (data_bytes + b >= frame.len ||
              words[i].data[8*b+:8] != frame.data[data_bytes+b]) begin
            fail($sformatf(
                 "egress %0d copy %0d (frame %0d): byte %0d differs",
                 g,
                 copy.id,
                 frame.id,
                 data_bytes + b
                 ));
            return;
          end
        end
        data_bytes += nbytes;
      end
      if (!words[words.size()-1].eof) begin
        fail($sformatf("egress %0d copy %0d: no eof", g, copy.id));
      end
      for (int i = 0; i + 1 < words.size(); i++) begin
        if (words[i].eof) begin
          fail($sformatf("egress %0d copy %0d: eof inside the frame", g, copy.id));
        end
      end
      if (frame.truncated) begin
        if (data_bytes >= frame.len || !words[words.size()-1].err) begin
          fail($sformatf("egress %0d copy %0d: truncated frame sent whole or good", g, copy.id));
        end
      end else begin
        if (data_bytes != frame.len) begin
          fail($sformatf(
               "egress %0d copy %0d frame %0d port %0d handle %0d trunc %0b ct %0b: %0d bytes of %0d",
               g,
               copy.id,
               frame.id,
               frame.port,
               frame.handle,
               frame.truncated,
               copy.act.cut_through,
               data_bytes,
               frame.len
               ));
        end
        if (words[words.size()-1].err != frame.err) begin
          fail($sformatf(
               "egress %0d copy %0d: error flag %0b, expected %0b",
               g,
               copy.id,
               words[words.size()-1].err,
               frame.err
               ));
        end
      end
      copies.delete(copy.id);
    endfunction

    // A reader may take a copy only while no list of higher rank of its egress
    // holds a copy enqueued more than `settle` cycles ago.
    function void take(input int g, input action_t act, input longint now, input int settle);
      copy_c copy;
      int    rank;
      if (!copies.exists(int'(act.seq))) begin
        return;
      end
      copy       = copies[int'(act.seq)];
      copy.taken = 1;
      if (act.fmt == FMT_DISCARD) begin
        return;
      end
      rank = list_rank(copy.qclass, copy.prio);
      for (int l = 0; l < rank; l++) begin
        for (int i = 0; i < expected[g][l].size(); i++) begin
          if (!expected[g][l][i].taken && expected[g][l][i].enqueued_at + longint'(settle) <= now) begin
            fail($sformatf(
                 "egress %0d: copy %0d of rank %0d taken while copy %0d of rank %0d waits",
                 g,
                 copy.id,
                 rank,
                 expected[g][l][i].id,
                 l
                 ));
            return;
          end
        end
      end
    endfunction

    // Copies left in the lists were lost unless the queue counted them dropped.
    function int unsent(input int g);
      int count;
      count = skipped[g];
      for (int l = 0; l < LISTS; l++) begin
        for (int i = 0; i < expected[g][l].size(); i++) begin
          if (expected[g][l][i].act.fmt != FMT_DISCARD) begin
            count++;
          end
        end
      end
      return count;
    endfunction

    function void forget_sent_lists();
      for (int g = 0; g < NUM_PORTS; g++) begin
        for (int l = 0; l < LISTS; l++) begin
          while (expected[g][l].size() != 0) begin
            copies.delete(expected[g][l][0].id);
            void'(expected[g][l].pop_front());
          end
        end
        skipped[g] = 0;
      end
    endfunction
  endclass

endpackage
