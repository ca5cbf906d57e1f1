# Units simulated at gate level, their control outputs and the unit test run on each netlist
from dataclasses import dataclass

# Unit netlists come from the large build's flow runs (syn/flow.sh UNIT large)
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
        test_filter=r"test_chan\.(gf64_reset_in_flight|flush_in_flight)$",
        test_count=2,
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
