// ib_nl_ctrl_names.svh: names of the control outputs of IB_NL_SET_CTRL (ib_nl_ports.svh), from
// the first (most significant) to the last.
function automatic string ib_nl_ctrl_name(int unsigned idx);
  case (idx)
    0:       return "m_axi_i_arvalid_o";
    1:       return "m_axi_i_rready_o";
    2:       return "m_axi_d_awvalid_o";
    3:       return "m_axi_d_wvalid_o";
    4:       return "m_axi_d_bready_o";
    5:       return "m_axi_d_arvalid_o";
    6:       return "m_axi_d_rready_o";
    7:       return "s_axi_awready_o";
    8:       return "s_axi_wready_o";
    9:       return "s_axi_bvalid_o";
    10:      return "s_axi_arready_o";
    11:      return "s_axi_rvalid_o";
    12:      return "periph_req_o";
    13:      return "fault_o";
    14:      return "safe_state_o";
    15:      return "reset_req_o";
    default: return "?";
  endcase
endfunction
