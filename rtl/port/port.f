rtl/port/iv_port_accept.sv
rtl/port/iv_port_addr.sv
rtl/port/iv_port_req_buf.sv
rtl/port/iv_port_rsp.sv
rtl/port/iv_port_snoop.sv
rtl/port/iv_port_turn.sv
rtl/port/iv_port.sv
