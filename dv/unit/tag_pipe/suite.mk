SUITE_TOPLEVEL := tb_tag_pipe
SUITE_TEST_MODULES := test_tag_pipe
SUITE_FILELISTS := dv/unit/tag_pipe/tag_pipe.f rtl/ram/models.f rtl/tagpipe/tagpipe.f
SUITE_SOURCES := rtl/chk/coo_tag_pipe_chk.sv dv/unit/tag_pipe/tb_tag_pipe.sv
SUITE_PYTHONPATH := dv/unit/tag_pipe
SUITE_SEED := 1
