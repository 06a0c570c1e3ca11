# Maunder-CCB directed scenarios

from dataclasses import dataclass, field
from pathlib import Path

import yaml

from .refmodel import STATE_NAMES, CoherenceError

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"
OPERATIONS = ("read_shared", "read_unique", "clean_unique", "write_back", "evict", "store")
STATES = {name: value for value, name in STATE_NAMES.items()}


class ScenarioError(ValueError):
    pass


@dataclass
class Scenario:
    name: str
    build: str
    description: str
    steps: list
    expect: list
    faults: list = field(default_factory=list)
    options: dict = field(default_factory=dict)
    source: str = ""

    @property
    def sockets(self):
        return 4 if str(self.build).upper() == "4S" else 2

    @property
    def executable(self):
        """True when every step and expectation uses the machine-readable form below."""
        return all(isinstance(step, dict) and step.get("op") in OPERATIONS + ("stall", "wait", "lose")
                   for step in self.steps) and all(
            isinstance(item, dict) and ({"state", "violation"} & set(item)) for item in self.expect)


def parse(data, source=""):
    missing = [key for key in ("name", "build", "steps", "expect") if key not in data]
    if missing:
        raise ScenarioError(f"{source}: missing {', '.join(missing)}")
    if str(data["build"]).upper() not in ("2S", "4S"):
        raise ScenarioError(f"{source}: build must be 2S or 4S, not {data['build']}")
    return Scenario(data["name"], str(data["build"]).upper(), data.get("description", ""),
                    list(data["steps"]), list(data["expect"]), list(data.get("faults", [])),
                    dict(data.get("options", {})), source)


def load_text(text, source="inline"):
    return parse(yaml.safe_load(text), source)


def load_cases(folder=CASES_DIR):
    """Every *.yaml file of the cases folder, sorted by name."""
    return [parse(yaml.safe_load(path.read_text()), path.name) for path in sorted(Path(folder).glob("*.yaml"))]


def line_of(system, reference):
    home, index = reference
    return system.lines[home][index]


def run(scenario, system):
    """Play a scenario on a system with .sim, .agents, .stall, .lose and .drain; return the violation or None."""
    if not scenario.executable:
        raise ScenarioError(f"{scenario.name}: steps are not in the executable form")
    steps = sorted(enumerate(scenario.steps), key=lambda item: (item[1].get("at", 0), item[0]))
    try:
        for _, step in steps:
            system.sim.run(until=step.get("at", system.sim.now))
            if step["op"] == "wait":
                system.sim.run(until=system.sim.now + step["cycles"])
            elif step["op"] == "stall":
                system.stall(step["from"], step["to"], step["class"], step["cycles"])
            elif step["op"] == "lose":
                system.lose(step["socket"])
            else:
                agent = system.agents[step["socket"]]
                line = line_of(system, step["line"])
                if not agent.operate(step["op"], line):
                    raise ScenarioError(f"{scenario.name}: socket {step['socket']} cannot {step['op']} "
                                        f"line {line:#x} in {STATE_NAMES[agent.state.get(line, 0)]}")
        system.drain()
    except CoherenceError as error:
        return error
    return None


def check(scenario, system, violation):
    """Compare the outcome with the scenario's expect list; return a list of mismatches."""
    problems = []
    wanted = [item["violation"] for item in scenario.expect if "violation" in item]
    if wanted and (violation is None or violation.kind not in wanted):
        problems.append(f"expected a {' or '.join(wanted)} violation, saw {violation or 'none'}")
    if not wanted and violation is not None:
        problems.append(f"unexpected violation: {violation}")
    for item in scenario.expect:
        if "state" in item:
            agent = system.agents[item["socket"]]
            line = line_of(system, item["line"])
            seen = STATE_NAMES[agent.state.get(line, 0)]
            allowed = item["state"] if isinstance(item["state"], list) else [item["state"]]
            if seen not in allowed:
                problems.append(f"socket {item['socket']} line {line:#x}: expected {'/'.join(allowed)}, saw {seen}")
    return problems
