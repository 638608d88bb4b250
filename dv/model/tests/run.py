import importlib.util
import os
import sys
import traceback

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))


def main():
    passed = failed = 0
    only = sys.argv[1:]
    for name in sorted(os.listdir(HERE)):
        if not (name.startswith("test_") and name.endswith(".py")):
            continue
        spec = importlib.util.spec_from_file_location(name[:-3], os.path.join(HERE, name))
        try:
            module = importlib.util.module_from_spec(spec)
            spec.loader.exec_module(module)
        except Exception:
            traceback.print_exc()
            print(f"FAIL {name}: import")
            failed += 1
            continue
        for test in sorted(t for t in dir(module) if t.startswith("test_")):
            if only and not any(word in f"{name}:{test}" for word in only):
                continue
            try:
                getattr(module, test)()
            except Exception:
                traceback.print_exc()
                print(f"FAIL {name}:{test}")
                failed += 1
            else:
                print(f"ok   {name}:{test}")
                passed += 1
    print(f"model: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
