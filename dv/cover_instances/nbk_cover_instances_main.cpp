// Simulation loop of the cover instance bench, and the count check
#include "verilated.h"
#include "verilated_cov.h"
#include "Vnbk_cover_instances_tb.h"
#include "svdpi.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <string>
#include <unistd.h>

namespace {

const char* const GROUPS[] = {"cg_readout_source.", "cg_hit_samples.", "cg_packet_type.",
                              "cg_error_class.",    "cg_sample_index.", "cg_port_mode."};

// Expected count by point, then by instance
std::map<std::string, std::map<std::string, int>> expected;

bool checked_group(const std::string& point) {
    for (const char* group : GROUPS) {
        if (point.compare(0, std::strlen(group), group) == 0) return true;
    }
    return false;
}

// Covergroup bins of a coverage file, summed over instances
bool read_counts(const std::string& path, std::map<std::string, long>& counts) {
    std::ifstream file{path};
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
        if (line.compare(0, 3, "C '") != 0) continue;
        const size_t close = line.rfind("' ");
        if (close == std::string::npos) return false;
        const std::string body = line.substr(3, close - 3);
        const long count = std::strtol(line.c_str() + close + 2, nullptr, 10);
        std::map<std::string, std::string> fields;
        size_t start = 0;
        while (start <= body.size()) {
            size_t end = body.find('\x01', start);
            if (end == std::string::npos) end = body.size();
            const std::string item = body.substr(start, end - start);
            const size_t split = item.find('\x02');
            if (split != std::string::npos) fields[item.substr(0, split)] = item.substr(split + 1);
            start = end + 1;
        }
        if (fields["t"] == "covergroup") counts[fields["h"]] += count;
    }
    return true;
}

}  // namespace

extern "C" void cover_expect(const char* instance_name, const char* point, int count) {
    expected[point][instance_name] += count;
}

int main(int argc, char** argv, char**) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<Vnbk_cover_instances_tb> topp{
        new Vnbk_cover_instances_tb{contextp.get(), ""}};

    while (VL_LIKELY(!contextp->gotFinish())) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }
    topp->final();

    // The data goes where the run asks for it. Without the option it goes to
    // a scratch file, to keep the working tree clean.
    std::string path;
    bool scratch = false;
    for (int arg = 1; arg < argc; ++arg) {
        const char* option = "+verilator+coverage+file+";
        if (std::strncmp(argv[arg], option, std::strlen(option)) == 0) {
            path = argv[arg] + std::strlen(option);
        }
    }
    if (path.empty()) {
        const char* folder = std::getenv("TMPDIR");
        std::string name = std::string{folder ? folder : "/tmp"} + "/cover_instances_XXXXXX";
        const int handle = mkstemp(&name[0]);
        if (handle < 0) {
            std::printf("ERROR: no scratch file for the coverage data\n");
            return 1;
        }
        close(handle);
        path = name;
        scratch = true;
    }
    contextp->coveragep()->write(path.c_str());

    std::map<std::string, long> counts;
    const bool readable = read_counts(path, counts);
    if (scratch) std::remove(path.c_str());
    if (!readable) {
        std::printf("ERROR: coverage data %s unreadable\n", path.c_str());
        return 1;
    }

    // Every bin of the six groups against the stimulus
    int errors = 0;
    int compared = 0;
    long events = 0;
    std::map<std::string, long> per_instance;
    for (const auto& entry : expected) {
        if (!counts.count(entry.first)) {
            std::printf("ERROR: %s expected but not in the coverage data\n", entry.first.c_str());
            ++errors;
        }
    }
    for (const auto& entry : counts) {
        if (!checked_group(entry.first)) continue;
        long want = 0;
        std::string split;
        for (const auto& part : expected[entry.first]) {
            want += part.second;
            per_instance[part.first] += part.second;
            split += " " + part.first + " " + std::to_string(part.second);
        }
        events += want;
        ++compared;
        const bool match = entry.second == want;
        std::printf("%s %-62s counted %5ld, expected %5ld%s%s\n", match ? "ok   " : "ERROR:",
                    entry.first.c_str(), entry.second, want, split.empty() ? "" : " from",
                    split.c_str());
        if (!match) ++errors;
    }
    for (const auto& entry : per_instance) {
        std::printf("%s: %ld samples driven\n", entry.first.c_str(),
                    entry.second);
    }

    if (per_instance.size() != 2 || events == 0 || compared == 0) {
        std::printf("TEST FAILED: the stimulus reached %zu instances and %ld bins\n",
                    per_instance.size(), events);
    } else if (errors) {
        std::printf("TEST FAILED: %d of %d bins miscounted\n", errors, compared);
    } else {
        std::printf("TEST PASSED: %d bins counted as driven\n", compared);
    }
    contextp->statsPrintSummary();
    return 0;
}
