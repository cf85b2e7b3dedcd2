from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent

# Cases left to make test-slow because the default set already runs what they check. Each top-level case here repeats
# a feature, filter, level count or corner case that a default case runs on both builds, and each unit case a unit
# that keeps at least one default run: on both builds, unless the other default runs reach every line, branch and
# cover bin that its run on the build it leaves reaches. doc/verification.rst maps each feature to the default cases that cover it.
SLOW_CASES = {
    # every segment at every filter and level count, in the two sweeps kept per build
    *(f"top/test_top.py::test_top[small-top_codec_{name}]"
      for name in ("all_zero_coefficients", "all_zero_samples", "checkerboard", "gradient", "edges", "texture",
                   "periodic64", "noise")),
    "top/test_top_sweep.py::test_top_sweep[large-top_sweep_53_l34]",
    "top/test_top_sweep.py::test_top_sweep[large-top_sweep_97_l12]",
    "top/test_top_sweep.py::test_top_sweep[small-top_sweep_53_l12]",
    "top/test_top_sweep.py::test_top_sweep[small-top_sweep_97_l34]",

    # the small build's own runs of the features that top_features_queue, top_features_traffic and
    # top_features_decode run on both builds
    *(f"top/test_top.py::test_top[small-{case}]"
      for case in ("top_interrupts", "top_completion_ring_full", "top_s1_buffers")),
    *(f"top/test_top_traffic.py::test_top_traffic[small-{case}]"
      for case in ("top_small_output_ring", "top_bresp_delays", "top_stream_write_error")),
    *(f"top/test_top_decode.py::test_top_decode[small-{case}]"
      for case in ("top_decode_length_fields", "top_decode_flat_and_empty", "top_abort_fetch",
                   "top_abort_mid_segment")),

    # read errors in every stage
    "top/test_top_traffic.py::test_top_traffic[small-top_read_errors]",

    # uncorrectable reconstruction words, and the next job after one
    *(f"top/test_top_corner.py::test_top_corner[{build}-{case}]"
      for build in ("small", "large")
      for case in ("top_ecc_reconstruction_next", "top_ecc_decode_double")),

    # tight budgets in buffers that held richer segments, as the sweeps alternate lossless and low-budget jobs
    "top/test_top_corner.py::test_top_corner[small-top_rich_then_tight]",
    "top/test_top_corner.py::test_top_corner[large-top_rich_then_tight]",

    # reset in each stage with an access in the first cycle after it
    "top/test_top_corner.py::test_top_corner[small-top_reset_first_access]",
    "top/test_top_corner.py::test_top_corner[large-top_reset_first_access]",

    # a full-width decode aborted in mid-decode before narrow segments: each case keeps its other build in the
    # default set, and these runs take more than a minute
    "top/test_top_lanes.py::test_top_lanes[small-top_lanes_abort_decode_then_narrow]",
    "top/test_top_lanes.py::test_top_lanes[large-top_lanes_abort_check_then_narrow]",

    # units
    # the large build's runs of the encoder stage and the tree writer: their small-build runs and the top-level cases
    # of the large build reach every line, branch and cover bin that these reach
    "unit/test_assembler.py::test_assembler[large]",
    "unit/test_tree_writer.py::test_tree_writer[large]",
    "unit/test_assembler.py::test_assembler[large_buffer128]",
    *(f"unit/test_dec_front.py::test_dec_front[{case}-{build}]"
      for build in ("small", "large")
      for case in ("prefixes", "stream_errors", "part_bounds", "budget_passes", "ring_wrap_and_read_error")),
    "unit/test_dec_front.py::test_dec_front[budget_ladder-small]",
    "unit/test_dec_front.py::test_dec_front[full_width-small]",
    "unit/test_dec_lane.py::test_dec_lane_rate[large]",
    "unit/test_dec_lane.py::test_dec_lane_rate[small]",
    "unit/test_enc_lane.py::test_enc_lane[large0]",
    "unit/test_enc_lane.py::test_enc_lane[small0]",
    "unit/test_fwd_dwt.py::test_fwd_keeps_up[large]",
    "unit/test_fwd_dwt.py::test_fwd_keeps_up[small]",
    "unit/test_tree_writer.py::test_transform_into_tree_writer[large]",
    "unit/test_tree_writer.py::test_transform_into_tree_writer[small]",

    # the longest model runs, whose properties the shorter ones check at other sizes
    "model/test_model_coder.py::test_lossless_full_width",
    "model/test_model_spiht.py::test_report_layout_matches_stream",
    "model/test_model_stream.py::test_budget_and_prefix[128-4]",
    "model/test_model_stream.py::test_budget_at_stream_length[2048]",
    "model/test_model_stream.py::test_cut_pass_lengths",
    "model/test_model_stream.py::test_prefix_decodes_parts_in_order",
    "model/test_model_stream.py::test_truncated_sweep",
    "model/test_model_tree.py::test_bijection_full_width",
}


def pytest_addoption(parser):
    parser.addoption("--icarus", action="store_true",
                     help="run only the cases marked icarus, which are left out otherwise (make test-icarus)")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long run kept out of the default CI set (make test-slow runs it)")
    config.addinivalue_line("markers", "icarus: top-level run on Icarus Verilog, selected by --icarus only")


def _whole_files(config):
    """Test files collected in full, so every case listed for them must have been found."""
    files = set()
    for arg in config.args:
        if "::" in arg:
            continue
        path = Path(arg).resolve()
        files.update([path] if path.is_file() else path.rglob("test_*.py"))
    return files


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    found = set()
    for item in items:
        name = Path(item.path).relative_to(HERE).as_posix() + "::" + item.name
        if name in SLOW_CASES:
            item.add_marker(pytest.mark.slow)
            found.add(name)

    # the Icarus runs and the Verilator runs never share a session
    icarus = config.getoption("--icarus")
    dropped = [item for item in items if (item.get_closest_marker("icarus") is not None) != icarus]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]

    # simulations first, with the unit benches that hold the longest runs ahead of the top level, and the many short
    # model tests last, so that the workers run out of work together
    order = {"unit": 0, "top": 1}
    items.sort(key=lambda item: order.get(Path(item.path).relative_to(HERE).parts[0], 2))

    # a listed case that no longer exists would leave its replacement in the default set unnoticed
    whole = _whole_files(config)
    stale = sorted(name for name in SLOW_CASES - found if (HERE / name.split("::")[0]).resolve() in whole)
    if stale:
        raise pytest.UsageError("SLOW_CASES in dv/tests/conftest.py names cases that do not exist: "
                                + ", ".join(stale))
