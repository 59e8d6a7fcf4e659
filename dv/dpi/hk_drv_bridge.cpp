// Hickory-AXI testbench: the DPI-C bridge between a driver test program (hk_drv_prog.c, on the
// C driver sw/hk_driver.c) and the testbench's APB requester.
//
// A step of the program runs in a thread of its own (hk_drv_begin). Its register functions
// (hk_host_read32 / hk_host_write32) post one request and block until the testbench answers.
// The testbench's process (hk_drv_bridge.sv) calls hk_drv_next, which waits while the program
// computes and returns as soon as the program has posted a request or finished the step; the
// process performs the access with its APB requester (simulated time passes there, in the
// testbench thread only) and answers with hk_drv_reply. So the program runs as a coroutine of
// the testbench process: only the testbench thread touches simulator state, and the program's
// accesses fall in the same cycles in every run (no dependence on thread scheduling).
#include <condition_variable>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <mutex>
#include <thread>
#include <vector>

#include "hk_drv_host.h"

namespace {

enum class State { kIdle, kRunning, kRequest, kDone };

struct Bridge {
    std::mutex mu;
    std::condition_variable cv;
    State state = State::kIdle;
    bool req_write = false;
    uint32_t req_addr = 0;
    uint32_t req_wdata = 0;
    uint32_t rsp_rdata = 0;
    int step_rc = 0;
    std::vector<uint32_t> params;
    std::vector<uint32_t> results;
};

// Never destroyed: a program thread may still wait on it when the simulation ends (a watchdog
// $finish in the middle of a step), so no destructor may run under it at exit.
Bridge &bridge() {
    static Bridge *b = new Bridge;
    return *b;
}

// One access from the program's thread: post it and wait for the answer.
uint32_t host_access(bool write, uint32_t addr, uint32_t wdata) {
    Bridge &b = bridge();
    std::unique_lock<std::mutex> lk(b.mu);
    b.req_write = write;
    b.req_addr = addr;
    b.req_wdata = wdata;
    b.state = State::kRequest;
    b.cv.notify_all();
    b.cv.wait(lk, [&b] { return b.state == State::kRunning; });
    return b.rsp_rdata;
}

void step_thread(uint32_t step) {
    int rc = hk_drv_prog_step(step);
    Bridge &b = bridge();
    std::lock_guard<std::mutex> lk(b.mu);
    b.step_rc = rc;
    b.state = State::kDone;
    b.cv.notify_all();
}

}  // namespace

extern "C" {

uint32_t hk_host_read32(void *arg, uint32_t offset) {
    (void)arg;
    return host_access(false, offset, 0);
}

void hk_host_write32(void *arg, uint32_t offset, uint32_t value) {
    (void)arg;
    (void)host_access(true, offset, value);
}

// Parameters and results are touched by the program's thread only while the testbench thread
// waits in hk_drv_next (or before hk_drv_begin / after the step is done).
uint32_t hk_host_param(uint32_t idx) {
    Bridge &b = bridge();
    return idx < b.params.size() ? b.params[idx] : 0u;
}

void hk_host_result(uint32_t value) { bridge().results.push_back(value); }

// ---- DPI-C imports of hk_drv_bridge.sv (testbench thread) ----

void hk_drv_set_param(int idx, int value) {
    Bridge &b = bridge();
    std::lock_guard<std::mutex> lk(b.mu);
    if (idx < 0) return;
    if (b.params.size() <= static_cast<size_t>(idx)) b.params.resize(idx + 1, 0u);
    b.params[idx] = static_cast<uint32_t>(value);
}

// Starts step `step` in a new thread; returns 0, or -1 while a step is still running.
int hk_drv_begin(int step) {
    Bridge &b = bridge();
    {
        std::lock_guard<std::mutex> lk(b.mu);
        if (b.state == State::kRunning || b.state == State::kRequest) return -1;
        b.results.clear();
        b.step_rc = 0;
        b.state = State::kRunning;
    }
    std::thread(step_thread, static_cast<uint32_t>(step)).detach();
    return 0;
}

// Waits until the program has posted an access (returns 1 for a read, 2 for a write, with the
// byte address and the write data) or finished the step (returns 0).
int hk_drv_next(int *addr, int *wdata) {
    Bridge &b = bridge();
    std::unique_lock<std::mutex> lk(b.mu);
    b.cv.wait(lk, [&b] { return b.state == State::kRequest || b.state == State::kDone ||
                                b.state == State::kIdle; });
    if (b.state != State::kRequest) {
        b.state = State::kIdle;
        return 0;
    }
    *addr = static_cast<int>(b.req_addr);
    *wdata = static_cast<int>(b.req_wdata);
    return b.req_write ? 2 : 1;
}

// The answer to the posted access (read data; ignored for a write); the program runs on.
void hk_drv_reply(int rdata) {
    Bridge &b = bridge();
    std::lock_guard<std::mutex> lk(b.mu);
    if (b.state != State::kRequest) {
        std::fprintf(stderr, "hk_drv_bridge: hk_drv_reply without a request\n");
        std::abort();
    }
    b.rsp_rdata = static_cast<uint32_t>(rdata);
    b.state = State::kRunning;
    b.cv.notify_all();
}

int hk_drv_rc(void) { return bridge().step_rc; }

int hk_drv_n_results(void) { return static_cast<int>(bridge().results.size()); }

int hk_drv_result(int idx) {
    Bridge &b = bridge();
    if (idx < 0 || static_cast<size_t>(idx) >= b.results.size()) return 0;
    return static_cast<int>(b.results[idx]);
}

}  // extern "C"
