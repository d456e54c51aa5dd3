// SAO observation point: parameters per CTU, in the text of the model's SAO records
module jr_tb_sao_monitor
  import jr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_s2_valid,
    input logic         i_s2_ready,
    input jr_ctu_desc_t i_s2_desc,

    input logic    i_sao_valid,
    input logic    i_sao_ready,
    input jr_sao_t i_sao
);

  typedef struct {
    int     tag;
    int     addr;
    longint accepted;
    longint offered;
    bit     pass1;
  } ctu_key_t;

  // The loop filter takes CTUs in the order stage 2 hands them over, and gives one
  // parameter set per CTU in the same order
  ctu_key_t pending     [$];
  jr_sao_t  params      [int][$];
  int       addrs       [int][$];
  longint   delays      [int][$];
  int       orphans = 0;
  int       first_pass_sets = 0;
  longint   now = 0;

  // The delay of a CTU runs from its descriptor handshake into the loop filter to the
  // first cycle its parameters are offered to the coder
  always @(posedge i_clk) begin
    ctu_key_t ctu;
    now <= now + 1;
    if (!i_rst_n) begin
      pending.delete();
    end else begin
      if (i_sao_valid && pending.size() != 0 && pending[0].offered < 0) pending[0].offered = now;
      // First-pass CTUs also get parameters, which are dropped when they come out
      if (i_s2_valid && i_s2_ready)
        pending.push_back('{int'(i_s2_desc.tag), int'(i_s2_desc.addr), now, -1, i_s2_desc.pass1});
      if (i_sao_valid && i_sao_ready) begin
        if (pending.size() == 0) begin
          $display("sao monitor: parameters without a CTU handed to the loop filter");
          orphans++;
        end else if (pending[0].pass1) begin
          void'(pending.pop_front());
          first_pass_sets++;
        end else begin
          ctu = pending.pop_front();
          if (ctu.addr == 0) begin
            params.delete(ctu.tag);
            addrs.delete(ctu.tag);
            delays.delete(ctu.tag);
          end
          params[ctu.tag].push_back(i_sao);
          addrs[ctu.tag].push_back(ctu.addr);
          delays[ctu.tag].push_back(ctu.offered - ctu.accepted);
        end
      end
    end
  end

  function automatic int count(int tag);
    return params.exists(tag) ? params[tag].size() : 0;
  endfunction

  // Field rules of the observation point: a merged set carries its neighbour's parameters,
  // and a component that is off or switched off by its slice flag is all zero
  function automatic string field_error(int tag, int index, bit sao_luma, bit sao_chroma,
                                        int columns);
    jr_sao_t sao = params[tag][index];
    jr_sao_t neighbour;
    int addr = addrs[tag][index];
    int from = -1;
    if (sao.merge_left) from = addr - 1;
    else if (sao.merge_up) from = addr - columns;
    if (from >= 0) begin
      int found = -1;
      foreach (addrs[tag][i]) if (addrs[tag][i] == from) found = i;
      if (found < 0)
        return $sformatf("CTU %0d merges from CTU %0d, which was not seen", addr, from);
      neighbour = params[tag][found];
      neighbour.merge_left = sao.merge_left;
      neighbour.merge_up = sao.merge_up;
      if (sao != neighbour)
        return $sformatf(
            "CTU %0d does not carry the parameters of CTU %0d it merges from", addr, from
        );
      return "";
    end
    if ((!sao_luma || sao.type_luma == 2'd0) &&
        (sao.type_luma != 2'd0 || sao.eo_luma != 2'd0 || sao.band_pos[0] != '0 || sao.offset[0] != '0))
      return $sformatf("CTU %0d luma is off but its fields are not zero", addr);
    if ((!sao_chroma || sao.type_chroma == 2'd0) &&
        (sao.type_chroma != 2'd0 || sao.eo_chroma != 2'd0 || sao.band_pos[2:1] != '0 ||
         sao.offset[2:1] != '0))
      return $sformatf("CTU %0d chroma is off but its fields are not zero", addr);
    return "";
  endfunction

  // Offsets are six-bit two's complement values
  function automatic int offset(jr_sao_t sao, int c, int k);
    int value = int'(sao.offset[c][k]);
    return value >= 32 ? value - 64 : value;
  endfunction

  function automatic string component_text(jr_sao_t sao, int c);
    logic [1:0] sao_type = (c == 0) ? sao.type_luma : sao.type_chroma;
    logic [1:0] eo_class = (c == 0) ? sao.eo_luma : sao.eo_chroma;
    string name = (c == 0) ? "y" : (c == 1) ? "cb" : "cr";
    string text;
    case (sao_type)
      2'd0: return $sformatf(" %s off", name);
      2'd1: text = $sformatf(" %s band %0d", name, sao.band_pos[c]);
      2'd2: text = $sformatf(" %s edge %0d", name, eo_class);
      default: return $sformatf(" %s type3", name);
    endcase
    for (int k = 0; k < 4; k++) text = {text, $sformatf("%s%0d", k ? "," : " ", offset(sao, c, k))};
    return text;
  endfunction

  // Only what the syntax carries is printed, so fields left over in a merged or
  // switched-off component do not count
  function automatic string line(int tag, int index, bit sao_luma, bit sao_chroma);
    jr_sao_t sao;
    string   text;
    if (index >= count(tag)) return "(none)";
    sao  = params[tag][index];
    text = $sformatf("sao %0d", addrs[tag][index]);
    if (!sao_luma && !sao_chroma) return {text, " none"};
    if (sao.merge_left) return {text, " merge left"};
    if (sao.merge_up) return {text, " merge up"};
    if (sao_luma) text = {text, component_text(sao, 0)};
    if (sao_chroma) text = {text, component_text(sao, 1), component_text(sao, 2)};
    return text;
  endfunction

endmodule
