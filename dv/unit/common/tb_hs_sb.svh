// Reference model of the handshake crossing: the queue of source transfers not yet taken by the
// destination. Checks each destination transfer against the head (delivered once, in order, with
// its data), that dst_valid is never high with nothing outstanding, and that no more than two
// transfers are outstanding at a source acceptance (the source holding register and the
// destination register are the only storage the specification describes).
class tb_hs_sb;
  string         name;
  logic   [31:0] q     [$];
  longint        n_src;
  longint        n_dst;

  function new(string name);
    this.name = name;
    n_src     = 0;
    n_dst     = 0;
  endfunction

  function void flush();
    q.delete();
  endfunction

  function void src_accept(logic [31:0] data);
    if (q.size() > 1)
      check_fail($sformatf(
                 "%s: source accepted a transfer with %0d still outstanding", name, q.size()));
    q.push_back(data);
    n_src++;
  endfunction

  // Destination presents dst_valid with data; taken when ready.
  function void dst_sample(logic [31:0] data, bit ready);
    if (q.size() == 0) begin
      check_fail($sformatf("%s: dst_valid high with no transfer outstanding (data %0h)", name, data
                 ));
      return;
    end
    n_checked++;
    if (data !== q[0])
      check_fail($sformatf("%s: dst_data %0h, expected %0h (transfer %0d)", name, data, q[0], n_dst
                 ));
    if (ready) begin
      void'(q.pop_front());
      n_dst++;
    end
  endfunction

endclass
