# Units simulated at gate level, their control outputs and the unit test run on each netlist
from dataclasses import dataclass

# Unit netlists come from the large build's flow runs of make pnr's kind (dv/gls/run.py, build/pnr)
BUILD = "large"


@dataclass(frozen=True)
class Unit:
    control: tuple
    test_module: str
    test_filter: str
    test_count: int
    # Run the test on the RTL first and hold the netlist to its outputs cycle by cycle
    reference: bool = False


UNITS = {
    "irb_ecn": Unit(
        control=("o_ent_valid", "o_done"),
        test_module="test_ecn",
        test_filter=r"test_ecn\.(gf256_rows|gf64_reset_in_row|flush_in_row)$",
        test_count=3,
    ),
    "irb_out": Unit(
        control=("o_job_ready", "o_beat_ready", "o_wr_req_valid", "o_wr_data_valid", "m_axis_tvalid",
                 "o_done_valid", "o_busy"),
        test_module="test_out",
        test_filter=r"test_out\.traffic$",
        test_count=1,
        reference=True,
    ),
    "irb_chan": Unit(
        control=("o_valid",),
        test_module="test_chan",
        test_filter=r"test_chan\.(gf64_reset_in_flight|flush_in_flight|qam_flush_in_flight)$",
        test_count=3,
    ),
    "irb_vnu_front": Unit(
        control=("o_valid",),
        test_module="test_vnu_front",
        test_filter=r"test_vnu_front\.(gf64_reset_in_flight|flush_in_flight)$",
        test_count=2,
    ),
    "irb_vnu_back": Unit(
        control=("o_valid",),
        test_module="test_vnu_back",
        test_filter=r"test_vnu_back\.(gf64_reset_in_flight|flush_in_flight)$",
        test_count=2,
    ),
    "irb_prep": Unit(
        control=("o_smp_rd_valid", "o_pipe_valid"),
        test_module="test_prep",
        test_filter=r"test_prep\.flush_in_flight$",
        test_count=1,
    ),
    "irb_enc": Unit(
        control=("o_job_ready", "o_done_valid", "o_row_req", "o_col_req", "o_rd_req_valid", "o_rd_rsp_ready",
                 "o_wr_req_valid", "o_wr_data_valid", "o_busy"),
        test_module="test_enc",
        test_filter=r"test_enc\.reset_in_mid_job$",
        test_count=1,
    ),
}


# Netlists put in place of their RTL inside the large build's irb_top by make gls-top, and the top-level
# tests run there. These are units with one instance in the top. irb_chan, irb_vnu_front and
# irb_vnu_back have 32 instances each and irb_ecn has 72, and with them in place Verilator had not
# finished elaborating the top after 26 minutes at 12 GB, nor one irb_pipe with its 24 netlists after
# 7 minutes at 7.6 GB, so they run only on their own (make gls). With irb_dma's netlist added to the
# three, Verilator took 32 minutes and stopped at a warning that is now waived, and that set has not
# run since. dv/gls/top.py --units takes any of them.
TOP_NETLISTS = ("irb_out", "irb_enc", "irb_prep")
# Every ECN of the large check node has BANKS = 3, not the default of 2 that make gls synthesizes, and
# the last level's are scaled. Each parameter set gets a netlist of its own, renamed, and a wrapper of
# the RTL module's name picks one per instance.
TOP_VARIANTS = {
    "irb_ecn": ("irb_ecn_netlists.sv", (
        ("banks3", "irb_ecn_banks3", {"BANKS": 3, "SCALED": 0}),
        ("banks3_scaled", "irb_ecn_banks3_scaled", {"BANKS": 3, "SCALED": 1}),
    )),
}
# Control outputs of the units that are simulated at gate level only inside the top
TOP_ONLY_CONTROL = {
    "irb_dma": ("o_rd_req_ready", "o_rd_rsp_valid", "o_wr_req_ready", "o_wr_data_ready", "o_wr_done", "o_wr_idle",
                "o_busy", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready"),
}
# Each test runs on the RTL top first. test_top_decode in dv/gls holds the C64[142,71] frames of
# test_decode's awgn_frames, because a whole test_decode case takes about 10 minutes on the RTL alone.
TOP_TESTS = (
    ("test_top_decode", "c64_142_frames"),
    ("test_faults", "reset_mid_traffic"),
)
# Verilator has no X, so the reset from a random state runs once per seed and every control output
# must follow the same values under all of them
TOP_RESET_SEEDS = (1, 2, 3, 4)
# Control outputs of irb_top itself
TOP_CONTROL = ("o_irq", "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
               "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
               "s_axis_tready", "m_axis_tvalid")
