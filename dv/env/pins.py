# -----------------------------------------------------------------------------
# pins.py : packing of per-port fields onto the top-level ports
# -----------------------------------------------------------------------------

# engine port fields: name on the BFM side, top-level port, width
ENG_INPUTS = [
    ("req_valid", "eng_req_valid", 1),
    ("req_opcode", "eng_req_opcode", 4),
    ("req_id", "eng_req_id", 5),
    ("req_addr", "eng_req_addr", 40),
    ("req_table", "eng_req_table", 4),
    ("req_atomic_op", "eng_req_atomic_op", 4),
    ("req_pin", "eng_req_pin", 1),
    ("req_data", "eng_req_data", 256),
    ("rsp_ready", "eng_rsp_ready", 1),
    ("snp_ready", "eng_snp_ready", 1),
    ("snpr_valid", "eng_snpr_valid", 1),
    ("snpr_line", "eng_snpr_line", 34),
    ("snpr_state", "eng_snpr_state", 2),
    ("snpr_last", "eng_snpr_last", 1),
    ("snpr_data", "eng_snpr_data", 256),
]

ENG_CONTROL_OUTPUTS = [
    ("req_credit", "eng_req_credit"),
    ("rsp_valid", "eng_rsp_valid"),
    ("snp_valid", "eng_snp_valid"),
    ("snpr_ready", "eng_snpr_ready"),
]

ENG_RSP_FIELDS = [
    ("rsp_id", "eng_rsp_id", 5),
    ("rsp_opcode", "eng_rsp_opcode", 4),
    ("rsp_result", "eng_rsp_result", 4),
    ("rsp_state", "eng_rsp_state", 2),
    ("rsp_pin_status", "eng_rsp_pin_status", 2),
    ("rsp_last", "eng_rsp_last", 1),
    ("rsp_poison", "eng_rsp_poison", 4),
    ("rsp_data", "eng_rsp_data", 256),
]

ENG_SNP_FIELDS = [
    ("snp_kind", "eng_snp_kind", 1),
    ("snp_line", "eng_snp_line", 34),
]

# the memory slaves own the other AXI signals through their channel objects
AXI_CONTROL_OUTPUTS = ["awvalid", "wvalid", "bready", "arvalid", "rready"]

HOST_IDLE_INPUTS = {
    "s_axi_awvalid": 0, "s_axi_awid": 0, "s_axi_awaddr": 0, "s_axi_awlen": 0,
    "s_axi_awsize": 0, "s_axi_awburst": 0, "s_axi_awcache": 0, "s_axi_awprot": 0,
    "s_axi_wvalid": 0, "s_axi_wdata": 0, "s_axi_wstrb": 0, "s_axi_wlast": 0,
    "s_axi_bready": 1, "s_axi_arvalid": 0, "s_axi_arid": 0, "s_axi_araddr": 0,
    "s_axi_arlen": 0, "s_axi_arsize": 0, "s_axi_arburst": 0, "s_axi_arcache": 0,
    "s_axi_arprot": 0, "s_axi_rready": 1,
    "apb_psel": 0, "apb_penable": 0, "apb_pwrite": 0, "apb_paddr": 0,
    "apb_pwdata": 0, "apb_pstrb": 0, "apb_pprot": 0,
}


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


class HdlPins:
    """Reads and writes the top level's flat ports; unchanged inputs are not
    written again. Unknown bits on an output are reported and read as zero."""

    def __init__(self, dut, num_ports, report):
        self.dut = dut
        self.num_ports = num_ports
        self.report = report
        self.last = {}
        self.handles = {}
        self.check_known = False

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = getattr(self.dut, name)
            self.handles[name] = handle
        return handle

    def put(self, name, value):
        if self.last.get(name) != value:
            self.handle(name).value = value
            self.last[name] = value

    def get(self, name):
        value, unknown = self.get_masked(name)
        if unknown and self.check_known:
            self.report(f"output {name} is unknown ({self.handle(name).value})")
        return value

    def get_masked(self, name):
        """Value with unknown bits read as zero, and the mask of unknown bits."""
        value = self.handle(name).value
        try:
            return (value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)), 0
        except ValueError:
            text = str(value)
            known = "".join(c if c in "01" else "0" for c in text)
            unknown = "".join("0" if c in "01" else "1" for c in text)
            return int(known, 2), int(unknown, 2)

    def get_fields(self, fields, valid):
        """Per-port fields; unknown bits are reported only on valid ports."""
        result = {}
        for field, name, width in fields:
            value, unknown = self.get_masked(name)
            values = unpack(value, width, self.num_ports)
            if unknown and self.check_known:
                bad = [p for p, x in enumerate(unpack(unknown, width, self.num_ports))
                       if x and valid[p]]
                if bad:
                    self.report(f"output {name} is unknown on valid port(s) {bad}")
            result[field] = values
        return result

    def write(self, rst_n, ports):
        self.put("rst_n", rst_n)
        for field, name, width in ENG_INPUTS:
            self.put(name, pack([p[field] for p in ports], width))

    def write_idle_host(self, axi=True):
        for name, value in HOST_IDLE_INPUTS.items():
            if axi or not name.startswith("s_axi_"):
                self.put(name, value)

    def read(self, ports_out, masters_out):
        n = self.num_ports
        control = {field: unpack(self.get(name), 1, n) for field, name in ENG_CONTROL_OUTPUTS}
        any_rsp = any(control["rsp_valid"])
        any_snp = any(control["snp_valid"])
        rsp = self.get_fields(ENG_RSP_FIELDS, control["rsp_valid"]) if any_rsp else None
        snp = self.get_fields(ENG_SNP_FIELDS, control["snp_valid"]) if any_snp else None
        for port in range(n):
            out = ports_out[port]
            for field in control:
                out[field] = control[field][port]
            if rsp is not None and out["rsp_valid"]:
                for field in rsp:
                    out[field] = rsp[field][port]
            if snp is not None and out["snp_valid"]:
                for field in snp:
                    out[field] = snp[field][port]
        for index, out in enumerate(masters_out):
            prefix = f"m{index}_axi_"
            for field in AXI_CONTROL_OUTPUTS:
                out[field] = self.get(prefix + field)
        return self.get("irq")
