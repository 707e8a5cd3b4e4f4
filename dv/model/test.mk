# Reference model self-test, C++ only

UNIT_TESTS += model_selftest

model_selftest_TOP   :=
model_selftest_FILES :=
model_selftest_MAIN  := yes
model_selftest_CPP   := dv/model/dm_back.cpp dv/model/dm_fp32.cpp dv/model/dm_front.cpp \
                        dv/model/dm_lists.cpp dv/model/dm_memory.cpp dv/model/dm_model.cpp \
                        dv/model/dm_packets.cpp dv/model/dm_pixels.cpp dv/model/dm_scene.cpp \
                        dv/model/dm_shader.cpp dv/model/test/model_selftest.cpp
model_selftest_ARGS  :=
