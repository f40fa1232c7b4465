import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402

out = pathlib.Path(sys.argv[1])
results = out / "results.txt"
if not results.exists():
    print("results.txt missing")
    sys.exit(1)

truth = json.loads((out / "truth.json").read_text())
table = doppler_trials.score(truth, doppler_trials.read_results(results))

names = doppler_trials.ESTIMATORS
print(f"{'trial':>5} {'scale':>10} {'status':>8} " + " ".join(f"{name:>9}" for name in names) + "  paths")
for row in table:
    print(f"{row['trial']:>5} {row['scale']:>+10.6f} {row['status']:>8} "
          + " ".join(f"{row[name + '_error']:>+9.1e}" for name in names) + f"  {row['paths']}")

fractions = {name: doppler_trials.fraction_within([row[name + "_error"] for row in table]) for name in names}
# The design column is the coarse scale of the detector and the sequencer, with no refinement pass.
print(f"coarse scale within {doppler_trials.TARGET:.0e} over {len(table)} trials: "
      + ", ".join(f"{name} {value:.3f}" for name, value in fractions.items()))
design = fractions["design"]
sys.exit(0 if design == 1.0 else 1)
