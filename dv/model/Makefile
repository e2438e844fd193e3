BUILD  ?= ../../build/model
CC      = gcc
CFLAGS ?= -std=c11 -O2 -Wall -Wextra -D_POSIX_C_SOURCE=200809L

SOURCES := main.c encode.c rc.c syntax.c cabac.c cabac_tables.c predict.c transform.c bitstream.c
HEADERS := model.h rc.h

$(BUILD)/alr_model: $(SOURCES) $(HEADERS) Makefile
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ $(SOURCES) -lm

.PHONY: clean
clean:
	rm -f $(BUILD)/alr_model
