rtl/iv_pkg.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_err_if.sv
rtl/if/iv_port_xbar_if.sv
rtl/common/iv_fifo.sv
rtl/common/iv_age_matrix.sv
rtl/port/iv_port_accept.sv
rtl/port/iv_port_addr.sv
rtl/port/iv_port_req_buf.sv
rtl/port/iv_port_rsp.sv
rtl/port/iv_port_snoop.sv
rtl/port/iv_port_turn.sv
rtl/port/iv_port.sv
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_port_chk.sv
rtl/sva/iv_port_bind.sv
rtl/sva/iv_port_rsp_chk.sv
rtl/sva/iv_port_rsp_bind.sv
dv/unit/port/tb_iv_port.sv
