// PORT 4 AT 10 GB/S
//
// Wire time at either attachment, the receive link-fault state of the reconciliation sublayer,
// and the bookkeeping of a local source whose frames may be dropped against its quota.
localparam realtime XG_BYTE_TIME = 0.8ns;
localparam realtime GMII_BYTE_TIME = 8ns;
localparam int XG_FAULT_WINDOW = 128;  // columns
localparam int XG_FAULT_COUNT = 4;

// A frame of `data_bytes` without FCS with its preamble and an average gap of 12 bytes
function automatic realtime model_wire_time(int data_bytes, realtime byte_time);
  return (data_bytes + rsp_pkg::FCS_BYTES + 8 + 12) * byte_time;
endfunction

class rsp_model_link_fault;
  int      state;  // 0 OK, 1 local fault, 2 remote fault
  int      entries[3];
  longint  column;
  longint  last_sequence = -1;
  int      last_kind;
  longint  recent[$];  // columns of sequences of last_kind since one of the other kind

  // One column as it arrives: 0 no sequence, 1 local fault, 2 remote fault
  function void step(int kind);
    if (kind != 0) begin
      if (kind != last_kind) recent.delete();
      last_kind = kind;
      recent.push_back(column);
      while (recent[0] <= column - XG_FAULT_WINDOW) void'(recent.pop_front());
      last_sequence = column;
      if (recent.size() >= XG_FAULT_COUNT && state != kind) begin
        state = kind;
        entries[kind]++;
      end
    end else if (state != 0 && column - last_sequence >= XG_FAULT_WINDOW) begin
      state = 0;
      recent.delete();
      last_kind = 0;
    end
    column++;
  endfunction

  function void idle(longint columns);
    repeat (columns) step(0);
  endfunction

  function void reset();
    state = 0;
    recent.delete();
    last_kind = 0;
    last_sequence = -1;
  endfunction
endclass

// Copies of a local source's frames against its drop counters. Every frame has `copies`
// destinations. A frame dropped at admission loses all of them, and a copy refused for credit
// or at a full queue loses one.
class rsp_model_quota_books;
  int frames;
  int copies;
  int delivered;

  function void sent(int destinations);
    frames++;
    copies += destinations;
  endfunction

  function void seen(int count);
    delivered += count;
  endfunction

  // Copies the drop counters account for, against those that did not arrive
  function bit balanced(int destinations, int unsigned whole_drops, int unsigned copy_drops,
                        output string text);
    int missing = copies - delivered;
    int counted = destinations * whole_drops + copy_drops;
    text = $sformatf("%0d frames, %0d copies, %0d delivered, %0d whole drops, %0d copy drops",
                     frames, copies, delivered, whole_drops, copy_drops);
    return missing == counted;
  endfunction
endclass
