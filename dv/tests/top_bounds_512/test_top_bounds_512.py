"""Tests of top_bounds run on the slice at 512 sets."""

from test_top_bounds import test_lock_woken_port_stream  # noqa: F401
